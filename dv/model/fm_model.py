"""Bit-exact transaction-level model of Fennimore-MLSE.

The recursion runs on a batch of bursts that share one configuration, vectorized over
bursts and survivors. FmModel wraps it with the registers, the configuration life cycle,
burst control and the output beats, and is what the case generator drives.
"""

from __future__ import annotations

from dataclasses import dataclass, field, replace
import numpy as np

# Fixed-point formats
MET_BITS = 18
MET_MOD = 1 << MET_BITS
MET_HALF = 1 << (MET_BITS - 1)
BM_MAX = 4095
DELTA_MAX = 4095
PHASE_MOD = 1 << 24
LLR_MAX = 31
BLOCK_LEN = 32
KNOWN_TAIL_BASE = 64
STATUS_BEATS = 3

# Timing epoch: τ and δ in T/2 samples with 22 fraction bits, μ of 12 bits
EPOCH_BITS = 24
EPOCH_FRAC = 22
EPOCH_MU_BITS = 12
TIM_PHI_SHIFT = 2
TIM_DRIFT_SHIFT = 8
TIM_WINDOW = 7

# Register map
REG_ID = 0x000
REG_BUILD0 = 0x004
REG_BUILD1 = 0x008
REG_GLB_ERR = 0x00C
REG_GLB_IRQ_EN = 0x010
REG_DROP_COUNT = 0x014
CTX_BASE = 0x1000
CTX_SPAN = 0x400
ID_VALUE = 0x464D4C01

CTRL = 0x000
STATUS = 0x004
ERR = 0x008
TRELLIS = 0x010
EST = 0x014
MU = 0x018
PHASE = 0x01C
FF = 0x020
BURST = 0x024
OUTPUT = 0x028
POOL = 0x02C
INIT_PHASE = 0x030
INIT_FREQ = 0x034
TIMING = 0x038
TIMING_GAIN = 0x03C
INIT_TAPS = 0x040
INIT_EPOCH = 0x060
INIT_DRIFT = 0x064
KNOWN = 0x080
FF_INIT_TAPS = 0x0C0
SUBSET = 0x100
BURSTS = 0x200
SYMBOLS = 0x204
DROPPED = 0x208
SATURATION = 0x20C
LAST_METRIC = 0x210
LAST_FLAGS = 0x214
SAVED_PHASE = 0x280
SAVED_FREQ = 0x284
SAVED_TAPS = 0x288
SAVED_FF = 0x2A8
SAVED_EPOCH = 0x2AC
SAVED_DRIFT = 0x2B0
SAVED_TIMING = 0x2B4
SAVED_ANTENNAS = 0x2B8
SAVED_FF_TAPS = 0x2C0

CTRL_ENABLE = 1 << 0
CTRL_RESET = 1 << 1
CTRL_COMMIT = 1 << 2

# Context ERR bits
ERR_REFUSED = 1 << 0
ERR_FROZEN_WRITE = 1 << 1
ERR_SHORT = 1 << 2
ERR_ODD = 1 << 3
ERR_ABORTED = 1 << 4
ERR_SATURATION = 1 << 5
ERR_DROPPED = 1 << 6

# GLB_ERR bits
GLB_REFUSED = 1 << 0
GLB_DROPPED = 1 << 1
GLB_BURST = 1 << 2
GLB_ABORT = 1 << 3
GLB_SATURATION = 1 << 4
GLB_FROZEN_WRITE = 1 << 5

# Build check reasons, STATUS bits 17:8
REASON_TRELLIS = 1 << 8
REASON_TAPS = 1 << 9
REASON_ESTIMATOR = 1 << 10
REASON_FILTER = 1 << 11
REASON_BURST = 1 << 12
REASON_TABLE = 1 << 13
REASON_POOL = 1 << 14
REASON_RELEASE = 1 << 15
REASON_TIMING = 1 << 16
REASON_ANTENNAS = 1 << 17
REASON_MASK = 0x3FF00

EST_FIXED, EST_LMS, EST_RLS = 0, 1, 2
RLS_TAPS = 4
RLS_G_LOG = 2
FORGET_MIN, FORGET_MAX = 0xE000, 0xFFC0
FF_BYPASS, FF_SURVIVOR, FF_SHARED = 0, 1, 2
STEP_TRAIN, STEP_DATA, STEP_TAIL = 1, 2, 3

OKAY, SLVERR = 0, 2


@dataclass(frozen=True)
class Build:
    name: str
    states: int
    m_log_max: int
    taps: int
    ff_taps: int
    contexts: int
    lanes: int
    g_max: int
    rls: bool
    pool_rows: int
    table: int
    queue: int
    tail_labels: int
    tail_max: int
    rls_rows: int
    ff_blocks: int
    timing: bool = True

    @property
    def lanes_log(self) -> int:
        return self.lanes.bit_length() - 1

    @property
    def gmax_log(self) -> int:
        return self.g_max.bit_length() - 1

    @property
    def n_max(self) -> int:
        return self.states.bit_length() - 1

    @property
    def build0(self) -> int:
        return self.states | (self.contexts << 16) | (self.lanes << 24)

    @property
    def build1(self) -> int:
        return (self.taps & 0xF) | (self.ff_taps << 4) | ((1 << self.m_log_max) << 16) \
            | (int(self.rls) << 24) | (int(self.timing) << 25)


LARGE = Build("large", 256, 4, 8, 16, 64, 32, 8, True, 512, 256, 64, 7, 16, 256, 16)
SMALL = Build("small", 16, 3, 4, 8, 8, 4, 1, False, 128, 64, 64, 3, 16, 0, 8)
BUILDS = {"large": LARGE, "small": SMALL}

# Ingress queue: places of two samples, one input register shared by every context
QUEUE_PLACES = 32
ROOM_MARGIN = 2


def room_high(places: int, input_beat: bool) -> bool:
    """s_axis_room of a context with `places` in use and, if input_beat, a beat of it in the
    input register"""
    return places + int(input_beat) + ROOM_MARGIN <= QUEUE_PLACES


@dataclass(frozen=True)
class RoomFill:
    limit: int
    stopped: int
    beyond: int


def room_fill() -> RoomFill:
    """One long burst into an empty queue that does not drain, one beat per cycle, cycle by
    cycle as Ingress flow control gives it.

    The sender first offers a beat only in the cycle after one with room high, until room
    stays low, and then offers whatever room says until s_axis_tready holds a beat. limit
    is the number of accepted beats up to which room is high, stopped the beats accepted
    when the first sender stops and beyond the beats the second one adds."""
    places, held = 0, 0
    register = None
    offer, ignore_room = True, False
    trace = []
    quiet = stopped = 0
    while quiet < 8 or not ignore_room:
        room = room_high(places, register is not None)
        ready = not (register == "place" and places == QUEUE_PLACES)
        if not ignore_room:
            trace.append((held, room))
        taken = offer and ready
        quiet = 0 if taken else quiet + 1

        # Input register and places of the next cycle
        if register == "first":
            register = None
        elif register == "place" and places < QUEUE_PLACES:
            places += 1
            register = None
        if taken:
            register = "place" if held % 2 else "first"
            held += 1
        if not ignore_room and quiet >= 8:
            stopped, ignore_room, quiet = held, True, 0
        offer = ignore_room or room
    limit = max(count for count, room in trace if room)
    assert all(room == (count <= limit) for count, room in trace)
    return RoomFill(limit, stopped, held - stopped)


# Features that this release contains. The build check refuses the others with reason 15.
FEATURE_RLS = "rls"
FEATURE_FRONT_FILTER = "front_filter"
FEATURE_SOVA = "sova"
FEATURE_TIMING = "timing"
FEATURE_TWO_ANTENNAS = "two_antennas"
RELEASE_FEATURES = frozenset({FEATURE_RLS, FEATURE_FRONT_FILTER, FEATURE_SOVA, FEATURE_TIMING,
                              FEATURE_TWO_ANTENNAS})
ALL_FEATURES = frozenset({FEATURE_RLS, FEATURE_FRONT_FILTER, FEATURE_SOVA, FEATURE_TIMING,
                          FEATURE_TWO_ANTENNAS})


# Integer helpers
def rnd(x, s):
    """floor((x + 2^(s-1)) / 2^s) on ints or int64 arrays"""
    return (x + (1 << (s - 1))) >> s


def sat(x, width):
    return np.minimum(np.maximum(x, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def rnd_sum2(x1, y1, x2, y2, s):
    """rnd(x1·y1 + x2·y2, s) without the 64-bit overflow of 32-bit operands"""
    mask = (1 << s) - 1
    high = x1 * (y1 >> s) + x2 * (y2 >> s)
    low = x1 * (y1 & mask) + x2 * (y2 & mask)
    return high + ((low + (1 << (s - 1))) >> s)


def mul_rnd(x, y, s):
    """rnd(x·y, s) without the 64-bit overflow of a wide x"""
    low = x & ((1 << s) - 1)
    return (x >> s) * y + ((low * y + (1 << (s - 1))) >> s)


def signed(value: int, width: int) -> int:
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Constellations, Ungerboeck labels
def point(m_log: int, label: int) -> tuple[int, int]:
    label &= 0xF
    if m_log == 1:
        return (-24 if label & 1 else 24, 0)
    if m_log == 2:
        low = label & 3
        return (17 if low in (0, 3) else -17, -17 if low & 2 else 17)
    if m_log == 3:
        return [(24, 0), (17, 17), (0, 24), (-17, 17), (-24, 0), (-17, -17), (0, -24),
                (17, -17)][label & 7]
    bit = [(label >> i) & 1 for i in range(4)]
    i_idx = 2 * bit[3] + bit[1]
    q_idx = 2 * (bit[2] ^ bit[3]) + (bit[0] ^ bit[1])
    return (8 * (2 * i_idx - 3), 8 * (2 * q_idx - 3))


POINT_RE = np.zeros((5, 16), dtype=np.int64)
POINT_IM = np.zeros((5, 16), dtype=np.int64)
for _m in range(1, 5):
    for _l in range(16):
        POINT_RE[_m, _l], POINT_IM[_m, _l] = point(_m, _l)

_TRIG = np.arange(1024)
COS = np.floor(16384 * np.cos(2 * np.pi * _TRIG / 1024) + 0.5).astype(np.int64)
SIN = np.floor(16384 * np.sin(2 * np.pi * _TRIG / 1024) + 0.5).astype(np.int64)


# Per-context configuration, one field per register field
@dataclass
class ContextConfig:
    m_log: int = 2
    n: int = 4
    k: int = 2
    z: int = 2
    nu: int = 0
    l: int = 2
    init_state: int = 0
    est: int = EST_LMS
    bm_shift: int = 4
    blind: bool = False
    from_saved: bool = False
    forget: int = 0
    mu: int = 0
    ff_mu: int = 0
    g1: int = 0
    g2: int = 0
    ff_mode: int = FF_BYPASS
    ff_taps: int = 0
    ff_base: int = 0
    ff_init: bool = False
    ff_init_taps: list = field(default_factory=lambda: [(0, 0)] * 16)
    pre_len: int = 0
    tail_len: int = 0
    tb_depth: int = 32
    sova_win: int = 0
    lock_thr: int = 0
    llr_shift: int = 0
    slot_base: int = 0
    rls_base: int = 0
    init_phase: int = 0
    init_freq: int = 0
    tim_on: bool = False
    tim_g1: int = 0
    tim_g2: int = 0
    init_epoch: int = 0
    init_drift: int = 0
    two_antennas: bool = False
    init_taps: list = field(default_factory=lambda: [(8192, 0)] + [(0, 0)] * 7)
    known: list = field(default_factory=lambda: [0] * 80)
    subset: list = field(default_factory=lambda: [0] * 256)

    @property
    def states(self) -> int:
        return 1 << self.n

    def copy(self) -> "ContextConfig":
        return replace(self, init_taps=list(self.init_taps), ff_init_taps=list(self.ff_init_taps),
                       known=list(self.known),
                       subset=list(self.subset))

    @property
    def timing_set(self) -> bool:
        return bool(self.tim_on or self.tim_g1 or self.tim_g2 or self.init_epoch or self.init_drift)

    def words(self, timing: bool | None = None) -> list[tuple[int, int]]:
        """Register writes (offset, value) that load this configuration. The timing words
        go out when timing is True, or by default when any of them is non-zero, so that a
        configuration without the timing epoch writes what it always did."""
        if timing is None:
            timing = self.timing_set
        out = [
            (TRELLIS, (self.m_log & 7) | (self.n & 0xF) << 4 | (self.k & 7) << 8
             | (self.z & 7) << 12 | (self.nu & 0xF) << 16 | (self.l & 7) << 20
             | (self.init_state & 0xFF) << 24),
            (EST, (self.est & 3) | (self.bm_shift & 0xF) << 4 | int(self.blind) << 8
             | int(self.from_saved) << 9 | int(self.two_antennas) << 10
             | (self.forget & 0xFFFF) << 16),
            (MU, (self.mu & 0xFFFF) | (self.ff_mu & 0xFFFF) << 16),
            (PHASE, (self.g1 & 0xFFFF) | (self.g2 & 0xFFFF) << 16),
            (FF, (self.ff_mode & 3) | (self.ff_taps & 0x1F) << 4 | (self.ff_base & 0x3F) << 16
             | int(self.ff_init) << 24),
            (BURST, (self.pre_len & 0x7F) | (self.tail_len & 0x1F) << 8
             | (self.tb_depth & 0x7F) << 16 | (self.sova_win & 0x7F) << 24),
            (OUTPUT, (self.lock_thr & 0xFFF) | (self.llr_shift & 7) << 16),
            (POOL, (self.slot_base & 0x1FF) | (self.rls_base & 0xFF) << 16),
            (INIT_PHASE, self.init_phase & 0xFFFFFF),
            (INIT_FREQ, self.init_freq & 0xFFFFFF),
        ]
        if timing:
            out += [(TIMING, int(self.tim_on)),
                    (TIMING_GAIN, (self.tim_g1 & 0xFFFF) | (self.tim_g2 & 0xFFFF) << 16)]
        for i, (re, im) in enumerate(self.init_taps):
            out.append((INIT_TAPS + 4 * i, (re & 0xFFFF) | (im & 0xFFFF) << 16))
        if timing:
            out += [(INIT_EPOCH, self.init_epoch & 0xFFFFFF), (INIT_DRIFT, self.init_drift & 0xFFFFFF)]
        out += pack_labels(KNOWN, self.known)
        if self.ff_init:
            for i, (re, im) in enumerate(self.ff_init_taps):
                out.append((FF_INIT_TAPS + 4 * i, (re & 0xFFFF) | (im & 0xFFFF) << 16))
        if self.nu > 0:
            out += pack_labels(SUBSET, self.subset[: max(8, (1 << self.nu) << self.k)])
        return out

    @classmethod
    def from_words(cls, words: dict[int, int]) -> "ContextConfig":
        def get(offset):
            return words.get(offset, 0)

        trellis, est, burst = get(TRELLIS), get(EST), get(BURST)
        return cls(
            m_log=trellis & 7, n=(trellis >> 4) & 0xF, k=(trellis >> 8) & 7,
            z=(trellis >> 12) & 7, nu=(trellis >> 16) & 0xF, l=(trellis >> 20) & 7,
            init_state=(trellis >> 24) & 0xFF,
            est=est & 3, bm_shift=(est >> 4) & 0xF, blind=bool((est >> 8) & 1),
            from_saved=bool((est >> 9) & 1), two_antennas=bool((est >> 10) & 1),
            forget=(est >> 16) & 0xFFFF,
            mu=get(MU) & 0xFFFF, ff_mu=(get(MU) >> 16) & 0xFFFF,
            g1=get(PHASE) & 0xFFFF, g2=(get(PHASE) >> 16) & 0xFFFF,
            ff_mode=get(FF) & 3, ff_taps=(get(FF) >> 4) & 0x1F, ff_base=(get(FF) >> 16) & 0x3F,
            ff_init=bool((get(FF) >> 24) & 1),
            ff_init_taps=[(signed(get(FF_INIT_TAPS + 4 * i), 16),
                           signed(get(FF_INIT_TAPS + 4 * i) >> 16, 16)) for i in range(16)],
            pre_len=burst & 0x7F, tail_len=(burst >> 8) & 0x1F, tb_depth=(burst >> 16) & 0x7F,
            sova_win=(burst >> 24) & 0x7F, lock_thr=get(OUTPUT) & 0xFFF,
            llr_shift=(get(OUTPUT) >> 16) & 7,
            slot_base=get(POOL) & 0x1FF, rls_base=(get(POOL) >> 16) & 0xFF,
            init_phase=get(INIT_PHASE) & 0xFFFFFF,
            init_freq=signed(get(INIT_FREQ), 24),
            tim_on=bool(get(TIMING) & 1), tim_g1=get(TIMING_GAIN) & 0xFFFF,
            tim_g2=(get(TIMING_GAIN) >> 16) & 0xFFFF,
            init_epoch=signed(get(INIT_EPOCH), 24), init_drift=signed(get(INIT_DRIFT), 24),
            init_taps=[(signed(get(INIT_TAPS + 4 * i), 16), signed(get(INIT_TAPS + 4 * i) >> 16, 16))
                       for i in range(8)],
            known=unpack_labels(words, KNOWN, 80),
            subset=unpack_labels(words, SUBSET, 256),
        )


def pack_labels(base: int, labels: list[int]) -> list[tuple[int, int]]:
    out = []
    for word in range((len(labels) + 7) // 8):
        value = 0
        for j, label in enumerate(labels[8 * word: 8 * word + 8]):
            value |= (label & 0xF) << (4 * j)
        out.append((base + 4 * word, value))
    return out


def unpack_labels(words: dict[int, int], base: int, count: int) -> list[int]:
    return [(words.get(base + 4 * (j // 8), 0) >> (4 * (j % 8))) & 0xF for j in range(count)]


# Register field masks of the pending copy, for storage and readback
PENDING_MASKS = {
    TRELLIS: 0xFF7F77F7, EST: 0xFFFF07F3, MU: 0xFFFFFFFF, PHASE: 0xFFFFFFFF,
    FF: 0x013F01F3, BURST: 0x7F7F1F7F, OUTPUT: 0x00070FFF, POOL: 0x00FF01FF,
    INIT_PHASE: 0x00FFFFFF, INIT_FREQ: 0x00FFFFFF,
    TIMING: 0x00000001, TIMING_GAIN: 0xFFFFFFFF, INIT_EPOCH: 0x00FFFFFF, INIT_DRIFT: 0x00FFFFFF,
}
for _i in range(8):
    PENDING_MASKS[INIT_TAPS + 4 * _i] = 0xFFFFFFFF
for _i in range(10):
    PENDING_MASKS[KNOWN + 4 * _i] = 0xFFFFFFFF
for _i in range(16):
    PENDING_MASKS[FF_INIT_TAPS + 4 * _i] = 0xFFFFFFFF
for _i in range(32):
    PENDING_MASKS[SUBSET + 4 * _i] = 0xFFFFFFFF


# Step geometry, as fm_geometry in the package
def geometry_g_log(cfg: ContextConfig, build: Build) -> int:
    n, k = cfg.n, cfg.k
    up_log = k + cfg.m_log - cfg.z
    if up_log > build.lanes_log:
        return 0
    g_log = min(build.lanes_log - up_log, build.gmax_log, n)
    if k < g_log < n and n < 2 * k + (g_log - k):
        g_log = k
    if cfg.est == EST_RLS:
        g_log = min(g_log, RLS_G_LOG)
    if cfg.ff_mode == FF_SURVIVOR:
        g_log = 0
    return g_log


def pool_rows(cfg: ContextConfig, build: Build) -> range:
    return range(cfg.slot_base, cfg.slot_base + (1 << (cfg.n - geometry_g_log(cfg, build))))


def pool_ranges(cfg: ContextConfig, build: Build) -> dict[str, range]:
    """Rows that a configuration owns in each pool"""
    out = {"slot": pool_rows(cfg, build)}
    if cfg.est == EST_RLS and build.rls:
        count = 1 << (cfg.n - geometry_g_log(cfg, build))
        out["rls"] = range(cfg.rls_base, cfg.rls_base + count)
    if cfg.ff_mode == FF_SURVIVOR:
        out["ff"] = range(cfg.ff_base, cfg.ff_base + 1)
    return out


POOL_SIZES = {"slot": lambda build: build.pool_rows, "rls": lambda build: build.rls_rows,
              "ff": lambda build: build.ff_blocks}


def lookahead_symbols(cfg: ContextConfig) -> int:
    """Symbols after its own whose samples a step waits for until the burst's TLAST"""
    if cfg.ff_mode in (FF_SURVIVOR, FF_SHARED):
        return max(cfg.tail_len, 1)
    if cfg.tim_on:
        return max(cfg.tail_len, 2)
    return cfg.tail_len


def build_check(cfg: ContextConfig, build: Build, features=RELEASE_FEATURES) -> int:
    """Reasons of the build check without the pool overlap, as STATUS bits 17:8"""
    reasons = 0
    trellis_ok = not (
        cfg.m_log == 0 or cfg.m_log > build.m_log_max or cfg.n > build.n_max
        or cfg.k == 0 or cfg.k > min(cfg.n, 4) or cfg.z > cfg.m_log or cfg.z < cfg.k
        or cfg.nu > cfg.n or (cfg.nu == 0 and cfg.z != cfg.k))
    if not trellis_ok:
        reasons |= REASON_TRELLIS
    if cfg.l + 1 > build.taps:
        reasons |= REASON_TAPS
    if cfg.est == 3 or (cfg.est == EST_RLS and (
            not build.rls or cfg.l + 1 > RLS_TAPS or cfg.n > 6
            or not FORGET_MIN <= cfg.forget <= FORGET_MAX)):
        reasons |= REASON_ESTIMATOR
    if cfg.ff_mode == 3 or cfg.ff_taps > build.ff_taps or (cfg.ff_mode == FF_SURVIVOR and cfg.n > 4) \
            or (cfg.ff_mode in (FF_SURVIVOR, FF_SHARED) and cfg.ff_taps < 2):
        reasons |= REASON_FILTER
    if cfg.pre_len > 64 or cfg.tail_len > build.tail_max or cfg.tb_depth == 0 \
            or cfg.tb_depth > 64 or cfg.sova_win > 64:
        reasons |= REASON_BURST
    table = (1 << cfg.nu) << cfg.k
    if table > build.table:
        reasons |= REASON_TABLE
    if trellis_ok and any(rows.stop > POOL_SIZES[pool](build)
                          for pool, rows in pool_ranges(cfg, build).items()):
        reasons |= REASON_POOL
    if (cfg.est == EST_RLS and FEATURE_RLS not in features) \
            or (cfg.ff_mode in (FF_SURVIVOR, FF_SHARED) and FEATURE_FRONT_FILTER not in features) \
            or (cfg.sova_win > 0 and FEATURE_SOVA not in features) \
            or (cfg.tim_on and FEATURE_TIMING not in features) \
            or (cfg.two_antennas and FEATURE_TWO_ANTENNAS not in features):
        reasons |= REASON_RELEASE
    if cfg.tim_on and cfg.ff_mode in (FF_SURVIVOR, FF_SHARED):
        reasons |= REASON_TIMING
    if cfg.two_antennas and (cfg.l + 1 > build.taps // 2 or (
            cfg.ff_mode in (FF_SURVIVOR, FF_SHARED) and cfg.ff_taps > build.ff_taps // 2)):
        reasons |= REASON_ANTENNAS
    return reasons


# RLS reciprocal: 64-entry seed table and two Newton steps
RECIP_TABLE = np.array([(2 * (1 << 23) + 129 + 2 * i) // (2 * (129 + 2 * i)) for i in range(64)],
                       dtype=np.int64)
P_DIAG_MAX = (1 << 31) - 1


def recip(d):
    """RECIP(d): mantissa y with 24 fraction bits and the leading-one position t"""
    d = np.asarray(d, dtype=np.int64)
    assert np.all(d > 0) and np.all(d < (1 << 53))
    t = np.frexp(d.astype(np.float64))[1].astype(np.int64) - 1
    x = d >> (t - 23)
    y = RECIP_TABLE[(x >> 17) - 64] << 8
    for _ in range(2):
        h = rnd(x * y, 23)
        y = rnd(y * ((1 << 25) - h), 24)
    return y, t


def forget_reciprocal(forget: int) -> int:
    return int(recip(np.int64(forget) << 20)[0])


def rls_active(cfg) -> np.ndarray:
    """Taps that RLS adapts: 0 .. L, without f_0 while the front filter adapts"""
    return np.array([i <= cfg.l and not (filter_adapts(cfg) and i == 0) for i in range(RLS_TAPS)])


def filter_adapts(cfg) -> bool:
    """While the front filter adapts, f_0 keeps its INIT value"""
    return cfg.ff_mode in (FF_SURVIVOR, FF_SHARED) and cfg.ff_mu > 0


def rls_init_p(mu: int) -> tuple[list, list]:
    """δ·I with p_ii = μ·2^15, as (re, im) rows of the full Hermitian matrix"""
    re = [[(mu << 15) if i == j else 0 for j in range(RLS_TAPS)] for i in range(RLS_TAPS)]
    return re, [[0] * RLS_TAPS for _ in range(RLS_TAPS)]


def hermitian_from_upper(new_re, new_im, old_re, old_im, update):
    """Entries i <= j where update holds take the new value, the rest keep the old one,
    and the lower triangle mirrors the upper"""
    upper = np.triu(np.ones((RLS_TAPS, RLS_TAPS), dtype=bool))
    strict = np.triu(upper, 1)
    re = np.where(update & upper, new_re, old_re)
    im = np.where(update & strict, new_im, np.where(strict, old_im, 0))
    re = np.where(upper, re, np.swapaxes(re, -1, -2))
    return re, im - np.swapaxes(im, -1, -2)


# Arithmetic of the bit-exact model; fm_float.FloatArith mirrors it without rounding
class IntArith:
    exact = True
    dtype = np.int64

    def rotate(self, r_re, r_im, theta):
        idx = ((theta + (1 << 13)) >> 14) & 1023
        c, s = COS[idx], SIN[idx]
        return rnd(r_re * c + r_im * s, 12), rnd(r_im * c - r_re * s, 12)

    def error(self, y, isi, f0a):
        return sat(rnd(y * 2048 - isi - f0a, 11), 16)

    def branch_metric(self, e_re, e_im, bm_shift):
        return np.minimum(BM_MAX, (e_re * e_re + e_im * e_im) >> bm_shift)

    def metric_sum(self, errors, bm_shift):
        """bm of the antennas' errors [(e_re, e_im), ...], d2 summed exactly before the shift"""
        d2 = sum(e_re * e_re + e_im * e_im for e_re, e_im in errors)
        return np.minimum(BM_MAX, d2 >> bm_shift)

    def tap_step(self, f, mu, prod):
        raw = f + rnd(mu * prod, 14)
        out = sat(raw, 16)
        return out, out != raw

    def detector(self, y_re, y_im, s_re, s_im):
        return sat(rnd(y_im * s_re - y_re * s_im, 6), 16)

    def detector_sum(self, terms):
        """Phase detector over the antennas [(y_re, y_im, s_re, s_im), ...]"""
        return sat(rnd(sum(y_im * s_re - y_re * s_im for y_re, y_im, s_re, s_im in terms), 6), 16)

    def phase_step(self, theta, omega, phi, g1, g2):
        theta_new = (theta + omega + rnd(g1 * phi, 2)) % PHASE_MOD
        omega_new = sat(omega + rnd(g2 * phi, 10), 24)
        return theta_new, omega_new

    def add_metric(self, metric, bm):
        return (metric + bm) % MET_MOD

    def forget_factor(self, forget):
        return forget_reciprocal(forget)

    def rls_update(self, p_re, p_im, f_re, f_im, a_re, a_im, active, e_re, e_im, forget, v):
        """One RLS update per destination. p (B, S, 4, 4) is the full Hermitian matrix, f and
        a (B, S, 4) with a zero outside the active set, e (B, S). Returns p, f and a flag per
        destination for a saturated tap or clamped entry."""
        p_re, p_im, k_re, k_im, hit = self.rls_gain(p_re, p_im, a_re, a_im, active, forget, v)
        out_re, out_im, saturated = self.rls_taps(f_re, f_im, k_re, k_im, active, e_re, e_im)
        return p_re, p_im, out_re, out_im, saturated | hit

    def rls_gain(self, p_re, p_im, a_re, a_im, active, forget, v):
        """Gain k and updated P of every destination, and a flag per destination for a
        clamped entry"""
        u_re = np.einsum("bsij,bsj->bsi", p_re, a_re) - np.einsum("bsij,bsj->bsi", p_im, a_im)
        u_im = np.einsum("bsij,bsj->bsi", p_re, a_im) + np.einsum("bsij,bsj->bsi", p_im, a_re)
        s = (a_re * u_re + a_im * u_im).sum(axis=2)
        d = (np.int64(forget) << 20) + np.maximum(s, 0)
        y, t = recip(d)
        uh_re, uh_im = rnd(u_re, 8), rnd(u_im, 8)
        shift = (t - 12)[..., None]
        half = np.int64(1) << (shift - 1)
        k_re = np.where(active, (uh_re * y[..., None] + half) >> shift, 0)
        k_im = np.where(active, (uh_im * y[..., None] + half) >> shift, 0)

        # Rank-one correction k·ûᴴ, rounded to 36 fraction bits
        ki_re, ki_im = k_re[..., :, None], k_im[..., :, None]
        uj_re, uj_im = uh_re[..., None, :], uh_im[..., None, :]
        corr_re = rnd_sum2(ki_re, uj_re, ki_im, uj_im, 20)
        corr_im = rnd_sum2(ki_im, uj_re, -ki_re, uj_im, 20)
        new_re = mul_rnd(p_re - corr_re, v, 23)
        new_im = mul_rnd(p_im - corr_im, v, 23)
        diag = np.eye(RLS_TAPS, dtype=bool)
        low = np.where(diag, 0, -(1 << 31))
        high = (1 << 31) - 1
        clamped_re = np.clip(new_re, low, high)
        clamped_im = np.clip(new_im, -(1 << 31), high)
        update = active[:, None] & active[None, :]
        upper = np.triu(np.ones((RLS_TAPS, RLS_TAPS), dtype=bool))
        hit = ((clamped_re != new_re) | ((clamped_im != new_im) & ~diag)) & update & upper
        p_re, p_im = hermitian_from_upper(clamped_re, clamped_im, p_re, p_im, update)
        return p_re, p_im, k_re, k_im, hit.any(axis=(2, 3))

    def rls_taps(self, f_re, f_im, k_re, k_im, active, e_re, e_im):
        """Tap update of one antenna with the shared gain, and a flag per destination for a
        saturated tap"""
        step_re = rnd(e_re[..., None] * k_re + e_im[..., None] * k_im, 17)
        step_im = rnd(e_im[..., None] * k_re - e_re[..., None] * k_im, 17)
        raw_re, raw_im = f_re + step_re, f_im + step_im
        out_re = np.where(active, sat(raw_re, 16), f_re)
        out_im = np.where(active, sat(raw_im, 16), f_im)
        saturated = (out_re != raw_re) | (out_im != raw_im)
        return out_re, out_im, (saturated & active).any(axis=2)

    # Front filter. Taps (..., N_f) in Q14, regressors x (..., N_f) of integer samples.
    def ff_sum(self, b_re, b_im, x_re, x_im):
        return ((b_re * x_re - b_im * x_im).sum(axis=-1),
                (b_re * x_im + b_im * x_re).sum(axis=-1))

    def ff_output(self, b_re, b_im, x_re, x_im):
        p_re, p_im = self.ff_sum(b_re, b_im, x_re, x_im)
        raw_re, raw_im = rnd(p_re, 14), rnd(p_im, 14)
        z_re, z_im = sat(raw_re, 12), sat(raw_im, 12)
        return z_re, z_im, (z_re != raw_re) | (z_im != raw_im)

    def ff_lag(self, next_re, next_im, x_re, x_im):
        return (rnd((next_re * x_re + next_im * x_im).sum(axis=-1), 8),
                rnd((next_im * x_re - next_re * x_im).sum(axis=-1), 8))

    def ff_error(self, e_re, e_im, theta):
        idx = ((theta + (1 << 13)) >> 14) & 1023
        c, s = COS[idx], SIN[idx]
        return sat(rnd(e_re * c - e_im * s, 14), 16), sat(rnd(e_im * c + e_re * s, 14), 16)

    def ff_tap_step(self, b_re, b_im, alpha, eps_re, eps_im, x_re, x_im):
        eps_re, eps_im = eps_re[..., None], eps_im[..., None]
        raw_re = b_re - rnd(alpha * (eps_re * x_re + eps_im * x_im), 16)
        raw_im = b_im - rnd(alpha * (eps_im * x_re - eps_re * x_im), 16)
        out_re, out_im = sat(raw_re, 16), sat(raw_im, 16)
        return out_re, out_im, ((out_re != raw_re) | (out_im != raw_im)).any(axis=-1)

    def ff_lookahead(self, p_re, p_im, alpha, eps_re, eps_im, c_re, c_im):
        raw_re = rnd(p_re * 256 - alpha * (eps_re * c_re - eps_im * c_im), 22)
        raw_im = rnd(p_im * 256 - alpha * (eps_re * c_im + eps_im * c_re), 22)
        z_re, z_im = sat(raw_re, 12), sat(raw_im, 12)
        return z_re, z_im, (z_re != raw_re) | (z_im != raw_im)

    # Timing epoch
    def tim_drift(self, drift, phi, g2):
        raw = drift - rnd(g2 * phi, TIM_DRIFT_SHIFT)
        out = sat(raw, EPOCH_BITS)
        return out, out != raw

    def tim_predict(self, tau, drift, phi, g1, g2):
        """δ' and the clamped τ' of every source, and its saturation event"""
        drift_new, drift_hit = self.tim_drift(drift, phi, g2)
        t = tau + drift_new - g1 * phi
        tau_new = sat(t, EPOCH_BITS)
        return tau_new, drift_new, drift_hit | (tau_new != t)

    def tim_interp(self, w_re, w_im, tau):
        """Catmull-Rom sample and derivative at epoch τ. w (B, 7) holds s(2j - 1) .. s(2j + 5)
        of a step j (s(-3) .. s(3) for INIT), tau (B, S) the epoch of step j + 1."""
        part = tau >> EPOCH_FRAC
        mu = (tau >> (EPOCH_FRAC - EPOCH_MU_BITS)) & ((1 << EPOCH_MU_BITS) - 1)
        index = (part + 2)[..., None] + np.arange(4)
        rows = np.arange(tau.shape[0]).reshape((-1,) + (1,) * (tau.ndim))
        out = []
        for w in (w_re, w_im):
            x = np.asarray(w, dtype=np.int64)[rows, index]
            xm, x0, x1, x2 = x[..., 0], x[..., 1], x[..., 2], x[..., 3]
            a3 = -xm + 3 * x0 - 3 * x1 + x2
            a2 = 2 * xm - 5 * x0 + 4 * x1 - x2
            a1 = x1 - xm
            a0 = 2 * x0
            h2 = a2 + rnd(a3 * mu, 12)
            h1 = a1 + rnd(h2 * mu, 12)
            h0 = a0 + rnd(h1 * mu, 12)
            g1 = 2 * a2 + rnd(3 * a3 * mu, 12)
            g0 = a1 + rnd(g1 * mu, 12)
            out.append((sat(rnd(h0, 1), 12), sat(g0, 16)))
        (r_re, d_re), (r_im, d_im) = out
        return r_re, r_im, d_re, d_im

    def tim_detector(self, eps_re, eps_im, d_re, d_im):
        return sat(rnd(eps_re * d_re + eps_im * d_im, TIM_PHI_SHIFT), 16)

    def tim_detector_sum(self, terms):
        """Timing detector over the antennas [(eps_re, eps_im, d_re, d_im), ...]"""
        total = sum(eps_re * d_re + eps_im * d_im for eps_re, eps_im, d_re, d_im in terms)
        return sat(rnd(total, TIM_PHI_SHIFT), 16)

    def relative(self, value, ref):
        return ((value - ref + MET_HALF) % MET_MOD) - MET_HALF

    def delta(self, c_ru, c_win):
        return np.minimum(DELTA_MAX, (c_ru - c_win) % MET_MOD)


INT_ARITH = IntArith()


class Engine:
    """Survivor state of a batch of bursts with one configuration, and its history"""

    def __init__(self, build: Build, cfg: ContextConfig, batch: int, init_taps, init_theta,
                 init_omega, arith=INT_ARITH, check_modulo=False, history=True, init_p=None,
                 ff_start=None, x0=None, timing=None, ant1_start=None):
        """ant1_start is antenna 1's INIT input of a two-antenna context: its x0 in filter
        modes, its window (w_re, w_im) with the timing epoch"""
        self.build, self.cfg, self.batch, self.arith = build, cfg, batch, arith
        self.antennas = 2 if cfg.two_antennas else 1
        self.tap_offsets = [a * (build.taps // 2) for a in range(self.antennas)]
        self.ff_offsets = [a * (build.ff_taps // 2) for a in range(self.antennas)]
        self.history = history
        self.check_modulo = check_modulo and arith.exact
        n, k = cfg.n, cfg.k
        self.S, self.U, self.P = 1 << n, 1 << k, 1 << (cfg.m_log - cfg.z)
        self.T = build.taps
        self.tail_mask = (1 << (4 * build.tail_labels)) - 1
        S, U, P = self.S, self.U, self.P
        dtype = arith.dtype

        # Candidate labels per source, branch label and parallel index
        src = np.arange(S)
        x = np.arange(U)
        if cfg.nu == 0:
            subset = np.broadcast_to(x, (S, U))
        else:
            table = np.array(cfg.subset[:256], dtype=np.int64)
            code = src & ((1 << cfg.nu) - 1)
            subset = table[(code[:, None] * U + x[None, :]) % 256]
        par = np.arange(P)
        zmask = (1 << cfg.z) - 1
        labels = ((subset[:, :, None] & zmask) | (par[None, None, :] << cfg.z)) & 0xF
        self.cand_label = labels.reshape(S, U * P)
        self.cand_x = np.repeat(x, P)[None, :].repeat(S, axis=0)
        self.cand_re = POINT_RE[cfg.m_log, self.cand_label].astype(dtype)
        self.cand_im = POINT_IM[cfg.m_log, self.cand_label].astype(dtype)
        self.point_re = POINT_RE[cfg.m_log].astype(dtype)
        self.point_im = POINT_IM[cfg.m_log].astype(dtype)
        self.branch_base = (np.arange(S * U) * P).reshape(S, U)
        self.tail_shift = 4 * np.arange(build.tail_labels)

        dest = np.arange(S)
        y = np.arange(U)
        self.preds = (dest[:, None] >> k) | (y[None, :] << (n - k))
        self.preds_flat = self.preds.reshape(-1)
        self.dest_x = dest & (U - 1)
        self.dest_index = dest[None, :]
        self.pred_x = np.broadcast_to(self.dest_x[:, None], (S, U))

        # INIT values in every slot
        B = batch
        self.metric = np.zeros((B, S), dtype=dtype)
        self.metric_abs = np.zeros((B, S), dtype=np.int64)
        if cfg.blind:
            self.valid = np.ones((B, S), dtype=bool)
        else:
            self.valid = np.zeros((B, S), dtype=bool)
            self.valid[:, cfg.init_state & (S - 1)] = True
        self.tail = np.zeros((B, S), dtype=np.int64)
        taps = np.asarray(init_taps)
        taps = np.broadcast_to(taps, (B, self.T, 2))
        self.f_re = np.repeat(taps[:, None, :, 0], S, axis=1).astype(dtype)
        self.f_im = np.repeat(taps[:, None, :, 1], S, axis=1).astype(dtype)
        self.theta = np.repeat(np.broadcast_to(np.asarray(init_theta, dtype=dtype), (B,))[:, None],
                               S, axis=1).copy()
        self.omega = np.repeat(np.broadcast_to(np.asarray(init_omega, dtype=dtype), (B,))[:, None],
                               S, axis=1).copy()
        self.init_best = int(cfg.init_state & (S - 1)) if not cfg.blind else 0
        if cfg.est == EST_RLS:
            p_re, p_im = init_p if init_p is not None else rls_init_p(cfg.mu)
            shape = (B, S, RLS_TAPS, RLS_TAPS)
            self.p_re = np.broadcast_to(np.asarray(p_re, dtype=dtype), shape).copy()
            self.p_im = np.broadcast_to(np.asarray(p_im, dtype=dtype), shape).copy()
            self.rls_mask = rls_active(cfg)
            self.forget_v = arith.forget_factor(cfg.forget)
        self.saturation = np.zeros(B, dtype=np.int64)
        if cfg.ff_mode in (FF_SURVIVOR, FF_SHARED):
            self._init_filter(ff_start, [x0, ant1_start][: self.antennas])
        if cfg.tim_on:
            if cfg.ff_mode != FF_BYPASS:
                raise ValueError("the timing epoch works with the front filter bypassed only")
            epoch, drift, w_re, w_im = timing
            self._init_timing(epoch, drift, [(w_re, w_im), ant1_start][: self.antennas])

        # History per step
        self.hist_win = []
        self.hist_label = []
        self.hist_ru = []
        self.hist_delta = []
        self.hist_delta_p = []
        self.best_state = []
        self.best_metric = []
        self.step_count = 0
        self.sova = cfg.sova_win > 0 and arith.exact
        self.hist_comp_d = []
        self.hist_comp_label = []
        self.hist_comp_pred = []

    def _get(self, prefix: str, a: int):
        """(re, im) of a per-antenna pair such as z, tr or td; antenna 1's carry a 1"""
        tag = prefix + ("1" if a else "")
        return getattr(self, tag + "_re"), getattr(self, tag + "_im")

    def _put(self, prefix: str, a: int, value):
        tag = prefix + ("1" if a else "")
        setattr(self, tag + "_re", value[0])
        setattr(self, tag + "_im", value[1])

    def _init_filter(self, ff_start, x0s):
        """Start taps and first output of the front filter in every slot"""
        A, cfg, B = self.arith, self.cfg, self.batch
        self.nf = nf = cfg.ff_taps
        count = self.build.ff_taps
        taps = np.zeros((count, 2), dtype=np.int64)
        if ff_start is None:
            for off in self.ff_offsets:
                taps[off + 1] = (1 << 14, 0)
        else:
            taps[: len(ff_start)] = np.asarray(ff_start)[:count]
        used = np.zeros(count, dtype=bool)
        for off in self.ff_offsets:
            used[off: off + nf] = True
        taps[~used] = 0
        b_re = np.broadcast_to(taps[:, 0].astype(A.dtype), (B, count)).copy()
        b_im = np.broadcast_to(taps[:, 1].astype(A.dtype), (B, count)).copy()

        # One event for the slots if either antenna's first output saturates
        outputs, hit = [], False
        for off, x0 in zip(self.ff_offsets, x0s):
            x_re, x_im = (np.asarray(v, dtype=A.dtype) for v in x0)
            z_re, z_im, z_hit = A.ff_output(b_re[:, off: off + nf], b_im[:, off: off + nf], x_re, x_im)
            outputs.append((z_re, z_im))
            hit = hit | z_hit
        S = self.S
        if cfg.ff_mode == FF_SURVIVOR:
            self.b_re = np.repeat(b_re[:, None, :], S, axis=1)
            self.b_im = np.repeat(b_im[:, None, :], S, axis=1)
            for a, (z_re, z_im) in enumerate(outputs):
                self._put("z", a, (np.repeat(z_re[:, None], S, axis=1),
                                   np.repeat(z_im[:, None], S, axis=1)))
            self.saturation += S * hit
        else:
            self.b_re, self.b_im = b_re, b_im
            for a, value in enumerate(outputs):
                self._put("z", a, value)
            self.last_eps = None
            self.last_x = None
            self.saturation += hit

    def _init_timing(self, epoch, drift, windows):
        """τ_0, δ_0, φ = 0 and each antenna's sample at τ_0 in every slot. Each window holds
        s(-3) .. s(3)."""
        A, B, S = self.arith, self.batch, self.S

        def spread(value):
            value = np.broadcast_to(np.asarray(value, dtype=np.int64), (B,))
            return np.repeat(value[:, None], S, axis=1).copy()

        self.tau, self.drift = spread(epoch), spread(drift)
        self.tim_phi = np.zeros((B, S), dtype=np.int64)
        for a, (w_re, w_im) in enumerate(windows):
            w_re = np.broadcast_to(np.asarray(w_re, dtype=np.int64), (B, TIM_WINDOW))
            w_im = np.broadcast_to(np.asarray(w_im, dtype=np.int64), (B, TIM_WINDOW))
            r_re, r_im, d_re, d_im = A.tim_interp(w_re, w_im, self.tau)
            self._put("tr", a, (r_re, r_im))
            self._put("td", a, (d_re, d_im))

    def _timing_step(self, src, errors, windows):
        """Prediction of every source, then copy-on-select with the winner's detector summed
        over the antennas"""
        A, cfg = self.arith, self.cfg
        bidx = np.arange(self.batch)[:, None]
        tau, drift, hit = A.tim_predict(self.tau, self.drift, self.tim_phi, cfg.tim_g1, cfg.tim_g2)
        self.saturation += hit.sum(axis=1)

        tau, drift = tau[bidx, src], drift[bidx, src]
        theta = self.theta[bidx, src]
        terms, samples = [], []
        for a, ((w_e_re, w_e_im), window) in enumerate(zip(errors, windows)):
            w_re, w_im = (np.asarray(v, dtype=np.int64) for v in window)
            samples.append(A.tim_interp(w_re, w_im, tau))
            eps_re, eps_im = A.ff_error(w_e_re, w_e_im, theta)
            d_re, d_im = self._get("td", a)
            terms.append((eps_re, eps_im, d_re[bidx, src], d_im[bidx, src]))
        self.tim_phi = A.tim_detector_sum(terms)
        self.tau, self.drift = tau, drift
        for a, (r_re, r_im, d_re, d_im) in enumerate(samples):
            self._put("tr", a, (r_re, r_im))
            self._put("td", a, (d_re, d_im))

    def survivor_timing(self, b: int, state: int):
        """τ and δ' of one survivor, as FINAL reports them, or None without timing"""
        if not self.cfg.tim_on:
            return None
        drift, _ = self.arith.tim_drift(self.drift[b, state], self.tim_phi[b, state],
                                        self.cfg.tim_g2)
        return int(self.tau[b, state]), int(drift)

    def _filter_step(self, src, errors, best_state, xs_now, xs_next):
        """Copy-on-select of the per-survivor filters, or the shared filters' update. Each
        antenna has its own filter in its half of the taps."""
        A, cfg = self.arith, self.cfg
        nf, alpha = self.nf, cfg.ff_mu
        bidx = np.arange(self.batch)[:, None]
        theta = self.theta[bidx, src]
        eps = [A.ff_error(e_re, e_im, theta) for e_re, e_im in errors]
        xs_now = [tuple(np.asarray(v, dtype=A.dtype) for v in x) for x in xs_now]
        xs_next = [tuple(np.asarray(v, dtype=A.dtype) for v in x) for x in xs_next]
        if cfg.ff_mode == FF_SURVIVOR:
            b_re, b_im = self.b_re[bidx, src], self.b_im[bidx, src]
            tap_any = z_any = False
            for a, off in enumerate(self.ff_offsets):
                (eps_re, eps_im), (x_re, x_im), (n_re, n_im) = eps[a], xs_now[a], xs_next[a]
                own = slice(off, off + nf)
                p_re, p_im = A.ff_sum(b_re[..., own], b_im[..., own], n_re[:, None], n_im[:, None])
                c_re, c_im = A.ff_lag(n_re, n_im, x_re, x_im)
                new_re, new_im, tap_hit = A.ff_tap_step(b_re[..., own], b_im[..., own], alpha,
                                                        eps_re, eps_im, x_re[:, None], x_im[:, None])
                b_re[..., own], b_im[..., own] = new_re, new_im
                z_re, z_im, z_hit = A.ff_lookahead(p_re, p_im, alpha, eps_re, eps_im, c_re[:, None],
                                                   c_im[:, None])
                self._put("z", a, (z_re, z_im))
                tap_any, z_any = tap_any | tap_hit, z_any | z_hit
            self.b_re, self.b_im = b_re, b_im
            self.saturation += tap_any.sum(axis=1) + z_any.sum(axis=1)
            return
        rows = np.arange(self.batch)
        if self.last_eps is not None:
            tap_any = False
            for a, off in enumerate(self.ff_offsets):
                (e_re, e_im), (l_re, l_im) = self.last_eps[a], self.last_x[a]
                own = slice(off, off + nf)
                new_re, new_im, tap_hit = A.ff_tap_step(self.b_re[:, own], self.b_im[:, own], alpha,
                                                        e_re, e_im, l_re, l_im)
                self.b_re[:, own], self.b_im[:, own] = new_re, new_im
                tap_any = tap_any | tap_hit
            self.saturation += tap_any
        self.last_eps = [(eps_re[rows, best_state], eps_im[rows, best_state]) for eps_re, eps_im in eps]
        self.last_x = xs_now
        z_any = False
        for a, off in enumerate(self.ff_offsets):
            n_re, n_im = xs_next[a]
            own = slice(off, off + nf)
            z_re, z_im, z_hit = A.ff_output(self.b_re[:, own], self.b_im[:, own], n_re, n_im)
            self._put("z", a, (z_re, z_im))
            z_any = z_any | z_hit
        self.saturation += z_any

    def survivor_filter(self, b: int, state: int):
        """Front-filter taps of one survivor (mode 1) or of the context (mode 2), or None"""
        if self.cfg.ff_mode == FF_SURVIVOR:
            b_re, b_im = self.b_re[b, state], self.b_im[b, state]
        elif self.cfg.ff_mode == FF_SHARED:
            b_re, b_im = self.b_re[b], self.b_im[b]
        else:
            return None
        return [(int(re), int(im)) for re, im in zip(b_re, b_im)]

    def step(self, r_re, r_im, kind: int, known: int, x_now=None, x_next=None, window=None,
             ant1=None):
        """One symbol step. In filter modes r is ignored and x_now, x_next are the (re, im)
        regressors x_j and x_(j+1), each (batch, N_f). With the timing epoch r is ignored and
        window is the (re, im) pair of samples s(2j - 1) .. s(2j + 5), each (batch, 7).
        A two-antenna context takes antenna 1's input in ant1, in the form of antenna 0's:
        its sample (re, im), its regressors (x_now, x_next) or its window."""
        A, cfg = self.arith, self.cfg
        S, U, P, L = self.S, self.U, self.P, cfg.l
        B = self.batch
        antennas = range(self.antennas)
        if cfg.tim_on:
            inputs = [self._get("tr", a) for a in antennas]
        elif cfg.ff_mode == FF_SURVIVOR:
            inputs = [self._get("z", a) for a in antennas]
        elif cfg.ff_mode == FF_SHARED:
            inputs = [(re[:, None], im[:, None]) for re, im in (self._get("z", a) for a in antennas)]
        else:
            inputs = []
            for re, im in [(r_re, r_im), ant1][: self.antennas]:
                inputs.append((np.broadcast_to(np.asarray(re, dtype=A.dtype), (B,))[:, None],
                               np.broadcast_to(np.asarray(im, dtype=A.dtype), (B,))[:, None]))

        # Rotation of every antenna by each source's own phase
        ys = [A.rotate(re, im, self.theta) for re, im in inputs]

        # Residual ISI from the source tail, and the candidate errors (B, S, U * P)
        if L > 0:
            hist = (self.tail[:, :, None] >> self.tail_shift[:L]) & 0xF
            a_re, a_im = self.point_re[hist], self.point_im[hist]
        errors = []
        for (y_re, y_im), off in zip(ys, self.tap_offsets):
            if L > 0:
                f_re, f_im = self.f_re[:, :, off + 1:off + L + 1], self.f_im[:, :, off + 1:off + L + 1]
                isi_re = (f_re * a_re - f_im * a_im).sum(axis=2)
                isi_im = (f_re * a_im + f_im * a_re).sum(axis=2)
            else:
                isi_re = isi_im = np.zeros((B, S), dtype=A.dtype)
            f0_re = self.f_re[:, :, off:off + 1]
            f0_im = self.f_im[:, :, off:off + 1]
            e_re = A.error(y_re[:, :, None], isi_re[:, :, None],
                           f0_re * self.cand_re - f0_im * self.cand_im)
            e_im = A.error(y_im[:, :, None], isi_im[:, :, None],
                           f0_re * self.cand_im + f0_im * self.cand_re)
            errors.append((e_re, e_im))
        bm = A.metric_sum(errors, cfg.bm_shift)

        if kind == STEP_TRAIN:
            allowed = self.cand_label == known
        elif kind == STEP_TAIL:
            allowed = self.cand_x == known
        else:
            allowed = None

        # Subset minimum: allowed first, then bm, then p
        big = np.inf if not A.exact else (1 << 40)
        if P == 1:
            br_bm, br_errors = bm, errors
            br_label = np.broadcast_to(self.cand_label, bm.shape)
            br_allowed = np.ones((S, U), dtype=bool) if allowed is None else allowed
            br_bm2 = np.full(bm.shape, BM_MAX, dtype=A.dtype)
        else:
            bm4 = bm.reshape(B, S, U, P)
            if allowed is None:
                bm_allowed = bm4
                br_allowed = np.ones((S, U), dtype=bool)
                pick = np.argmin(bm4, axis=3)
            else:
                allowed4 = allowed.reshape(S, U, P)
                bm_allowed = np.where(allowed4, bm4, big)
                br_allowed = allowed4.any(axis=2)
                pick = np.where(br_allowed, np.argmin(bm_allowed, axis=3), np.argmin(bm4, axis=3))
            flat = (self.branch_base + pick).reshape(B, S * U)
            rows = np.arange(B)[:, None]

            def branch(value):
                return value.reshape(B, S * U * P)[rows, flat].reshape(B, S, U)

            br_bm = branch(bm)
            br_errors = [(branch(e_re), branch(e_im)) for e_re, e_im in errors]
            br_label = self.cand_label.reshape(S * U * P)[flat].reshape(B, S, U)
            second = np.partition(bm_allowed, 1, axis=3)[..., 1]
            br_bm2 = np.where(second >= big, BM_MAX, second)

        # Add, compare, select
        preds, xs = self.preds, self.pred_x
        c_bm = br_bm[:, preds, xs]
        c_valid = self.valid[:, preds] & br_allowed[preds, xs]
        cand = A.add_metric(self.metric[:, preds], c_bm)
        if U == 1:
            win = np.zeros((B, S), dtype=np.int64)
            n_valid = c_valid[:, :, 0].astype(np.int64)
            y_ru = win
            c_win = cand[:, :, 0]
            delta = np.full((B, S), DELTA_MAX, dtype=A.dtype)
        else:
            first_valid = np.argmax(c_valid, axis=2)
            ref = np.take_along_axis(cand, first_valid[..., None], axis=2)
            rel_valid = np.where(c_valid, A.relative(cand, ref), big)
            order = np.argsort(rel_valid, axis=2, kind="stable")
            win = order[:, :, 0]
            n_valid = c_valid.sum(axis=2)
            has_ru = n_valid >= 2
            y_ru = np.where(has_ru, order[:, :, 1], np.where(win == 0, 1, 0))
            c_win = np.take_along_axis(cand, win[..., None], axis=2)[..., 0]
            c_ru = np.take_along_axis(cand, y_ru[..., None], axis=2)[..., 0]
            delta = np.where(has_ru, A.delta(c_ru, c_win), DELTA_MAX)
        new_valid = n_valid > 0

        if self.sova:
            self._sova_competitors(bm, allowed, c_win, win, br_label, self.preds_flat[
                self.dest_index * U + win])

        if self.check_modulo:
            self._check_modulo(c_bm, c_valid, win, new_valid)

        # Winner's branch per destination
        bidx = np.arange(B)[:, None]
        src = self.preds_flat[self.dest_index * U + win]
        w_x = self.dest_x[None, :]
        w_label = br_label[bidx, src, w_x]
        w_errors = [(e_re[bidx, src, w_x], e_im[bidx, src, w_x]) for e_re, e_im in br_errors]
        delta_p = br_bm2[bidx, src, w_x] - br_bm[bidx, src, w_x]

        # Best state
        best_state, best_metric = self._best(c_win, new_valid)

        # Survivor update, copy-on-select. Every antenna's taps take the same regressor.
        tail_src = self.tail[bidx, src]
        f_re = self.f_re[bidx, src]
        f_im = self.f_im[bidx, src]
        first_tap = 1 if filter_adapts(cfg) else 0
        if cfg.est == EST_LMS and L + 1 > first_tap:
            reg = np.empty((B, S, L + 1), dtype=np.int64)
            reg[:, :, 0] = w_label
            if L > 0:
                reg[:, :, 1:] = (tail_src[:, :, None] >> self.tail_shift[:L]) & 0xF
            reg = reg[:, :, first_tap:]
            a_re, a_im = self.point_re[reg], self.point_im[reg]
            hit = np.zeros((B, S), dtype=bool)
            for (w_e_re, w_e_im), off in zip(w_errors, self.tap_offsets):
                prod_re = w_e_re[:, :, None] * a_re + w_e_im[:, :, None] * a_im
                prod_im = w_e_im[:, :, None] * a_re - w_e_re[:, :, None] * a_im
                own = slice(off + first_tap, off + L + 1)
                new_re, sat_re = A.tap_step(f_re[:, :, own], cfg.mu, prod_re)
                new_im, sat_im = A.tap_step(f_im[:, :, own], cfg.mu, prod_im)
                f_re[:, :, own] = new_re
                f_im[:, :, own] = new_im
                hit |= (sat_re | sat_im).any(axis=2)
            self.saturation += hit.sum(axis=1)
        elif cfg.est == EST_RLS:
            active = self.rls_mask
            reg = np.zeros((B, S, RLS_TAPS), dtype=np.int64)
            reg[:, :, 0] = w_label
            if L > 0:
                reg[:, :, 1:L + 1] = (tail_src[:, :, None] >> self.tail_shift[:L]) & 0xF
            a_re = np.where(active, self.point_re[reg], 0)
            a_im = np.where(active, self.point_im[reg], 0)
            p_re, p_im, k_re, k_im, hit = A.rls_gain(self.p_re[bidx, src], self.p_im[bidx, src],
                                                     a_re, a_im, active, cfg.forget, self.forget_v)
            for (w_e_re, w_e_im), off in zip(w_errors, self.tap_offsets):
                own = slice(off, off + RLS_TAPS)
                new_re, new_im, saturated = A.rls_taps(f_re[:, :, own], f_im[:, :, own], k_re, k_im,
                                                       active, w_e_re, w_e_im)
                f_re[:, :, own] = new_re
                f_im[:, :, own] = new_im
                hit = hit | saturated
            self.p_re, self.p_im = p_re, p_im
            self.saturation += hit.sum(axis=1)
        if cfg.ff_mode in (FF_SURVIVOR, FF_SHARED):
            xs_now, xs_next = [x_now], [x_next]
            if self.antennas == 2:
                xs_now.append(ant1[0])
                xs_next.append(ant1[1])
            self._filter_step(src, w_errors, best_state, xs_now, xs_next)
        if cfg.tim_on:
            self._timing_step(src, w_errors, [window, ant1][: self.antennas])
        terms = []
        for (y_re, y_im), (w_e_re, w_e_im) in zip(ys, w_errors):
            yw_re, yw_im = y_re[bidx, src], y_im[bidx, src]
            terms.append((yw_re, yw_im, yw_re - w_e_re, yw_im - w_e_im))
        phi = A.detector_sum(terms)
        theta, omega = A.phase_step(self.theta[bidx, src], self.omega[bidx, src], phi, cfg.g1, cfg.g2)

        self.tail = ((tail_src << 4) | w_label) & self.tail_mask
        self.f_re, self.f_im = f_re, f_im
        self.theta, self.omega = theta, omega
        self.metric = c_win
        self.valid = new_valid

        # Long statistical runs keep only the last step, since they never trace back
        if not self.history:
            for name in ("hist_win", "hist_label", "hist_ru", "hist_delta", "hist_delta_p",
                         "best_state", "best_metric", "hist_comp_d", "hist_comp_label",
                         "hist_comp_pred"):
                getattr(self, name).clear()
        self.hist_win.append(win.astype(np.int8))
        self.hist_label.append(w_label.astype(np.int8))
        self.hist_ru.append(y_ru.astype(np.int8))
        self.hist_delta.append(delta)
        self.hist_delta_p.append(delta_p)
        self.best_state.append(best_state)
        self.best_metric.append(best_metric)
        self.step_count += 1

    def _sova_competitors(self, bm, allowed, c_win, win, br_label, src):
        """Competitor of every label bit at every destination: its scaled difference D,
        its label at this step and its predecessor state"""
        cfg, A = self.cfg, self.arith
        S, U, P, B = self.S, self.U, self.P, self.batch
        bidx = np.arange(B)[:, None]

        # Every candidate (y, p) of every destination, shape (B, S, U, P)
        pred3 = np.broadcast_to(self.preds[:, :, None], (S, U, P))
        col3 = np.broadcast_to(self.dest_x[:, None, None] * P + np.arange(P)[None, None, :],
                               (S, U, P))
        counted = self.valid[:, pred3]
        if allowed is not None:
            counted = counted & allowed[pred3, col3]
        cost = A.add_metric(self.metric[:, pred3], bm[:, pred3, col3])
        delta = A.delta(cost, c_win[:, :, None, None])
        label = self.cand_label[pred3, col3]
        y3 = np.arange(U)[None, :, None]
        p3 = np.arange(P)[None, None, :]

        # Keys of the candidates and of the winner
        w_label = br_label[bidx, src, self.dest_x[None, :]]
        w_par = w_label >> cfg.z
        if cfg.nu == 0:
            key = np.broadcast_to(y3 | (p3 << cfg.k), (S, U, P))
            w_key = win | (w_par << cfg.k)
        else:
            key = label
            w_key = w_label
        winner = (y3[None] == win[:, :, None, None]) & (p3[None] == w_par[:, :, None, None])

        # Order (delta, y, p) as one rank
        rank = (delta * (U * P) + y3[None] * P + p3[None]).reshape(B, S, U * P)
        delta = delta.reshape(B, S, U * P)
        label = label.reshape(S, U * P)
        pred_flat = pred3.reshape(S, U * P)
        rows = np.arange(S)[None, :]
        comp_d = np.full((B, S, cfg.m_log), LLR_MAX, dtype=np.int8)
        comp_label = np.zeros((B, S, cfg.m_log), dtype=np.int8)
        comp_pred = np.zeros((B, S, cfg.m_log), dtype=np.int16)
        for bit in range(cfg.m_log):
            differs = ((key[None] >> bit) ^ (w_key[:, :, None, None] >> bit)) & 1
            qualifies = (counted & ~winner & (differs == 1)).reshape(B, S, U * P)
            pick = np.argmin(np.where(qualifies, rank, 1 << 40), axis=2)
            found = qualifies.any(axis=2)
            chosen = np.take_along_axis(delta, pick[..., None], axis=2)[..., 0]
            comp_d[:, :, bit] = np.where(found, np.minimum(LLR_MAX, chosen >> cfg.llr_shift),
                                         LLR_MAX)
            comp_label[:, :, bit] = label[rows, pick]
            comp_pred[:, :, bit] = pred_flat[rows, pick]
        self.hist_comp_d.append(comp_d)
        self.hist_comp_label.append(comp_label)
        self.hist_comp_pred.append(comp_pred)

    def _best(self, metric, valid):
        A = self.arith
        big = np.inf if not A.exact else (1 << 40)
        first = np.argmax(valid, axis=1)
        ref = np.take_along_axis(metric, first[:, None], axis=1)
        rel = np.where(valid, A.relative(metric, ref), big)
        best = np.where(valid.any(axis=1), np.argmin(rel, axis=1), 0)
        return best, np.take_along_axis(metric, best[:, None], axis=1)[:, 0]

    def _check_modulo(self, c_bm, c_valid, win, new_valid):
        """Shadow metrics without the modulo: the spread rule holds and decisions agree"""
        absolute = self.metric_abs[:, self.preds] + c_bm
        big = np.iinfo(np.int64).max
        masked = np.where(c_valid, absolute, big)
        win_abs = np.argmin(masked, axis=2)
        if np.any((win_abs != win) & new_valid):
            raise AssertionError("modulo compare disagrees with the absolute metric")
        lo = masked.min(axis=2)
        hi = np.where(c_valid, absolute, -1).max(axis=2)
        if np.any(new_valid & (hi - lo >= MET_HALF)):
            raise AssertionError("candidate spread reached half the modulo range")
        self.metric_abs = np.take_along_axis(absolute, win_abs[..., None], axis=2)[..., 0]

    @property
    def steps(self) -> int:
        return self.step_count

    BATCH_FIELDS = ("metric", "metric_abs", "valid", "tail", "f_re", "f_im", "theta", "omega",
                    "saturation", "p_re", "p_im", "b_re", "b_im", "z_re", "z_im", "last_eps",
                    "last_x", "tau", "drift", "tim_phi", "tr_re", "tr_im", "td_re", "td_im",
                    "z1_re", "z1_im", "tr1_re", "tr1_im", "td1_re", "td1_im",
                    "hist_win", "hist_label", "hist_ru", "hist_delta", "hist_delta_p",
                    "best_state", "best_metric", "hist_comp_d", "hist_comp_label", "hist_comp_pred")

    def keep(self, rows):
        """Drop every burst of the batch except rows, so that long statistical runs only
        carry the bursts that still matter"""
        rows = np.asarray(rows)

        def cut(value):
            if isinstance(value, np.ndarray):
                return value[rows]
            if isinstance(value, (tuple, list)):
                return type(value)(cut(item) for item in value)
            return value

        for name in self.BATCH_FIELDS:
            if hasattr(self, name):
                setattr(self, name, cut(getattr(self, name)))
        self.batch = len(rows)

    def survivor(self, b: int, state: int):
        """Taps, theta, omega and metric of one survivor"""
        taps = [(int(self.f_re[b, state, i]), int(self.f_im[b, state, i])) for i in range(self.T)]
        return taps, int(self.theta[b, state]), int(self.omega[b, state]), int(self.metric[b, state])

    def survivor_p(self, b: int, state: int):
        """Full Hermitian P of one RLS survivor as (re, im) rows, or None"""
        if self.cfg.est != EST_RLS:
            return None
        return (self.p_re[b, state].astype(np.int64).tolist(),
                self.p_im[b, state].astype(np.int64).tolist())

    def traceback(self, start_step: int, stop_step: int, start_state):
        """Labels of steps stop_step .. start_step on the path from start_state"""
        state = np.asarray(start_state, dtype=np.int64).copy()
        bidx = np.arange(self.batch)
        labels = np.zeros((self.batch, start_step - stop_step + 1), dtype=np.int64)
        for j in range(start_step, stop_step - 1, -1):
            labels[:, j - stop_step] = self.hist_label[j][bidx, state]
            y = self.hist_win[j][bidx, state].astype(np.int64)
            state = (state >> self.cfg.k) | (y << (self.cfg.n - self.cfg.k))
        return labels


def sova_reliability(engine: Engine, b: int, first: int, last: int, start: int, start_state: int,
                     window: int) -> np.ndarray:
    """Reliabilities R of symbols first .. last of one traceback block, (symbols, m_log)"""
    cfg = engine.cfg
    n, k = cfg.n, cfg.k
    bits = cfg.m_log
    label_mask = (1 << bits) - 1

    def back(step, state):
        return (state >> k) | (int(engine.hist_win[step][b, state]) << (n - k))

    # Surviving path from the start step
    states, labels = {}, {}
    state = int(start_state)
    for j in range(start, first - 1, -1):
        states[j] = state
        labels[j] = int(engine.hist_label[j][b, state]) & label_mask
        state = back(j, state)

    reliability = np.full((last - first + 1, bits), LLR_MAX, dtype=np.int64)
    for j in range(first, start + 1):
        low, high = max(first, j - window + 1), min(j, last)
        if low > high:
            continue
        d_j = states[j]
        for bit in range(bits):
            diff = int(engine.hist_comp_d[j][b, d_j, bit])
            if diff >= LLR_MAX:
                continue

            # Follow the competitor path down to the window's low end or until it merges
            other = int(engine.hist_comp_label[j][b, d_j, bit]) & label_mask
            state = int(engine.hist_comp_pred[j][b, d_j, bit])
            i = j
            while True:
                if i <= high:
                    changed = other ^ labels[i]
                    for flipped in range(bits):
                        if (changed >> flipped) & 1:
                            cell = reliability[i - first]
                            cell[flipped] = min(cell[flipped], diff)
                i -= 1
                if i < low or state == states[i]:
                    break
                other = int(engine.hist_label[i][b, state]) & label_mask
                state = back(i, state)
    return reliability


def filter_start(build: Build, cfg: ContextConfig, taps=None) -> list[tuple[int, int]]:
    """Start taps of the filter: the given taps, or a unit tap on b_1, zero from N_f up.
    A two-antenna context has a filter in each half of the taps, each with its own b_1."""
    half = build.ff_taps // 2 if cfg.two_antennas else build.ff_taps
    out = [(0, 0)] * build.ff_taps
    if taps is None:
        for off in range(0, build.ff_taps, half):
            out[off + 1] = (1 << 14, 0)
    else:
        out[: len(taps)] = [tuple(t) for t in taps][: build.ff_taps]
    return [tap if i % half < cfg.ff_taps else (0, 0) for i, tap in enumerate(out)]


def timing_window(half_re, half_im, j: int):
    """s(2j - 1) .. s(2j + 5) of a batch of T/2 bursts (batch, 2N) as (re, im), with s(m) = 0
    outside 0 .. 2N - 1. INIT takes j = -1."""
    out = []
    for half in (half_re, half_im):
        half = np.atleast_2d(np.asarray(half, dtype=np.int64))
        length = half.shape[1]
        padded = np.concatenate([half, np.zeros((half.shape[0], 1), dtype=np.int64)], axis=1)
        index = 2 * j - 1 + np.arange(TIM_WINDOW)
        out.append(padded[:, np.where((index >= 0) & (index < length), index, length)])
    return out[0], out[1]


def data_beat(label: int, m_log: int, reliability=None) -> int:
    value = label & 0xF
    for bit in range(m_log):
        size = LLR_MAX if reliability is None else int(reliability[bit])
        llr = -size if (label >> bit) & 1 else size
        value |= (llr & 0x3F) << (4 + 6 * bit)
    return value


class BurstRunner:
    """One burst of one context from INIT to FINAL"""

    def __init__(self, build: Build, cfg: ContextConfig, init_taps, init_theta, init_omega,
                 init_p=None, ff_start=None, tim_start=None):
        self.build, self.cfg = build, cfg
        self.init_taps = [tuple(t) for t in init_taps]
        self.init_theta, self.init_omega = init_theta, init_omega
        self.init_p = init_p
        self.filtered = cfg.ff_mode in (FF_SURVIVOR, FF_SHARED)
        self.ff_start = filter_start(build, cfg, ff_start) if self.filtered else None
        self.timed = bool(cfg.tim_on)
        if tim_start is None:
            tim_start = (cfg.init_epoch, cfg.init_drift)
        self.tim_start = (int(tim_start[0]), int(tim_start[1])) if self.timed else None
        self.engine = None
        if not (self.filtered or self.timed):
            self.engine = Engine(build, cfg, 1, np.array(init_taps), init_theta, init_omega,
                                 init_p=init_p)
        self.samples: list[tuple[int, int, int, int]] = []
        self.two = bool(cfg.two_antennas)
        self.tlast = False
        self.n_symbols = None
        self.next_block = 0
        self.pre_tail_metric = 0
        self.beats: list[tuple[int, int, int]] = []
        self.done = False
        self.status = None

        # An INIT that issues after an abort reads every sample as 0
        self.aborted = False
        self.serial = 0

        # Set while output backpressure keeps the context from issuing any step
        self.held = False

        # Set while the context's status-record room is full, which holds only the FINAL step
        self.final_held = False

    def add(self, sample, tlast: bool):
        """sample is (re, im) of antenna 0, or (re, im, re, im) of antennas 0 and 1. A
        one-antenna context never reads antenna 1."""
        self.samples.append(tuple(sample[:4]) + (0, 0) * (len(sample) < 4))
        if tlast:
            self.tlast = True
            self.n_symbols = len(self.samples) // 2
        self.advance()

    @property
    def steps(self) -> int:
        return 0 if self.engine is None else self.engine.steps

    @property
    def queued(self) -> int:
        return len(self.samples) - 2 * self.steps

    def start_filter(self):
        """INIT of a filter context, which reads the first pair of the burst"""
        self.engine = Engine(self.build, self.cfg, 1, np.array(self.init_taps), self.init_theta,
                             self.init_omega, init_p=self.init_p, ff_start=self.ff_start,
                             x0=self.regressor(0),
                             ant1_start=self.regressor(0, 1) if self.two else None)

    def start_timing(self):
        """INIT of a timing context, which reads the pairs of symbols 0 and 1"""
        w_re, w_im = self.window(-1)
        self.engine = Engine(self.build, self.cfg, 1, np.array(self.init_taps), self.init_theta,
                             self.init_omega, init_p=self.init_p,
                             timing=(self.tim_start[0], self.tim_start[1], w_re, w_im),
                             ant1_start=self.window(-1, 1) if self.two else None)

    def bound(self) -> int:
        """Samples that a step or INIT may read; those from 2N up read 0"""
        if self.aborted:
            return 0
        return 2 * self.n_symbols if self.tlast else len(self.samples)

    def window(self, j: int, antenna: int = 0):
        """s(2j - 1) .. s(2j + 5) of one antenna of this burst as (re, im) rows"""
        bound = self.bound()
        w = np.zeros((2, 1, TIM_WINDOW), dtype=np.int64)
        for i in range(TIM_WINDOW):
            m = 2 * j - 1 + i
            if 0 <= m < bound:
                w[:, 0, i] = self.samples[m][2 * antenna: 2 * antenna + 2]
        return w[0], w[1]

    def regressor(self, j: int, antenna: int = 0):
        """x_j of one antenna as (re, im) rows of one burst"""
        bound = self.bound()
        x = np.zeros((2, 1, self.cfg.ff_taps), dtype=np.int64)
        for i in range(self.cfg.ff_taps):
            m = 2 * j + 1 - i
            if 0 <= m < bound:
                x[:, 0, i] = self.samples[m][2 * antenna: 2 * antenna + 2]
        return x[0], x[1]

    def step_kind(self, j: int) -> tuple[int, int]:
        cfg = self.cfg
        if self.n_symbols is not None and j >= self.n_symbols - cfg.tail_len:
            return STEP_TAIL, cfg.known[KNOWN_TAIL_BASE + j - (self.n_symbols - cfg.tail_len)]
        if j < cfg.pre_len:
            return STEP_TRAIN, cfg.known[j]
        return STEP_DATA, 0

    def advance(self):
        cfg = self.cfg
        if self.held:
            return
        if self.filtered and self.engine is None and len(self.samples) >= 2:
            self.start_filter()
        if self.timed and self.engine is None and (len(self.samples) >= 4 or self.tlast):
            self.start_timing()
        if self.tlast:
            if self.n_symbols < cfg.pre_len + cfg.tail_len + 1:
                self.finish(short=True)
                return
            limit = self.n_symbols
        else:
            limit = len(self.samples) // 2 - lookahead_symbols(cfg)
        while self.steps < limit:
            j = self.engine.steps
            kind, known = self.step_kind(j)
            re, im, re1, im1 = self.samples[2 * j]
            if self.filtered:
                ant1 = (self.regressor(j, 1), self.regressor(j + 1, 1)) if self.two else None
                self.engine.step(re, im, kind, known, self.regressor(j), self.regressor(j + 1),
                                 ant1=ant1)
            elif self.timed:
                self.engine.step(re, im, kind, known, window=self.window(j),
                                 ant1=self.window(j, 1) if self.two else None)
            else:
                self.engine.step(re, im, kind, known, ant1=(re1, im1) if self.two else None)
            if kind != STEP_TAIL:
                self.pre_tail_metric = int(self.engine.best_metric[-1][0])
            self.emit_blocks()
        if self.tlast:
            # Every step may have issued before TLAST, as in bypass with tail_len 0 and an odd
            # count, and the last blocks only fall due once N is known
            self.emit_blocks()
            if not self.final_held:
                self.finish()

    def emit_blocks(self):
        cfg = self.cfg
        done = self.steps - 1
        end = None if self.n_symbols is None else self.n_symbols - cfg.tail_len
        while True:
            first = cfg.pre_len + BLOCK_LEN * self.next_block
            if end is not None and first >= end:
                return
            last = first + BLOCK_LEN - 1
            depth = max(cfg.tb_depth, cfg.sova_win - 1)
            if end is not None:
                last = min(last, end - 1)
                start = min(last + depth, self.n_symbols - 1)
            else:
                start = last + depth
            if start > done:
                return
            start_state = self.engine.best_state[start]
            labels = self.engine.traceback(start, first, start_state)[0]
            reliability = None
            if cfg.sova_win > 0:
                reliability = sova_reliability(self.engine, 0, first, last, start,
                                               int(start_state[0]), cfg.sova_win)
            for i, label in enumerate(labels[: last - first + 1]):
                soft = None if reliability is None else reliability[i]
                self.beats.append((data_beat(int(label), cfg.m_log, soft), 0, 0))
            self.next_block += 1

    def finish(self, short=False, aborted=False):
        cfg, build = self.cfg, self.build
        self.aborted = aborted
        odd = self.tlast and len(self.samples) % 2 == 1 and not aborted
        if self.engine is None and self.timed:
            self.start_timing()
        elif self.engine is None:
            self.start_filter()
        p_matrix = None
        ff_taps = self.ff_start
        timing = self.tim_start
        if short or self.engine.steps == 0:
            taps, theta, omega, metric = self.init_taps, self.init_theta, self.init_omega, 0
            lock = False
        else:
            best = int(self.engine.best_state[-1][0])
            taps, theta, omega, metric = self.engine.survivor(0, best)
            p_matrix = self.engine.survivor_p(0, best)
            if self.filtered:
                ff_taps = self.engine.survivor_filter(0, best)
            if self.timed:
                timing = self.engine.survivor_timing(0, best)
            diff = signed(metric - self.pre_tail_metric, MET_BITS)
            lock = not aborted and cfg.tail_len > 0 and diff <= cfg.lock_thr * cfg.tail_len
        # A short burst clears bit 28, because events of its last TRAIN steps can still be on
        # their way when its end is known. They still count and set ERR bit 5.
        events = int(self.engine.saturation[0])
        saturated = events > 0 and not short
        word0 = (metric & (MET_MOD - 1)) | int(lock) << 24 | int(short) << 25 | int(odd) << 26 \
            | int(aborted) << 27 | int(saturated) << 28
        status = [word0, theta & 0xFFFFFF, omega & 0xFFFFFFFF]
        status += [(re & 0xFFFF) | (im & 0xFFFF) << 16 for re, im in taps[: build.taps]]
        if self.filtered:
            status += [(re & 0xFFFF) | (im & 0xFFFF) << 16 for re, im in ff_taps]
        if self.timed:
            status += [value & 0xFFFFFFFF for value in timing]
        for i, word in enumerate(status):
            self.beats.append((word, 1, int(i == len(status) - 1)))
        self.status = dict(metric=metric, lock=lock, short=short, odd=odd, aborted=aborted,
                           saturated=saturated, saturation_events=events,
                           taps=list(taps), theta=theta, omega=omega, word0=word0, p=p_matrix,
                           ff=list(ff_taps) if self.filtered else None, timing=timing)
        self.done = True


class Context:
    def __init__(self, build: Build, index: int):
        self.build, self.index = build, index
        self.pending: dict[int, int] = {}
        self.frozen: ContextConfig | None = None
        self.active: ContextConfig | None = None
        self.enabled = False
        self.err = 0
        self.reasons = 0
        self.bursts = 0
        self.symbols = 0
        self.dropped = 0
        self.saturation = 0
        self.last_metric = 0
        self.last_flags = 0
        self.saved = None
        self.saved_antennas = 0
        self.input_mid_burst = False
        self.dropping = False
        self.runner: BurstRunner | None = None
        self.outputs: list[tuple[int, int, int]] = []
        self.held = False
        self.final_held = False

        # Bursts queued behind the current one, oldest first, as (samples, TLAST queued)
        self.queue: list[tuple[list[tuple[int, int]], bool]] = []

        # While the traceback is held, beats wait in order with the serial of their burst
        self.trace_held = False
        self.waiting: list[tuple[int, tuple[int, int, int]]] = []
        self.serial = 0

    @property
    def accepts(self) -> bool:
        return self.enabled and (self.frozen is not None or self.active is not None)


def sat32(value: int) -> int:
    return min(value, 0xFFFFFFFF)


class FmModel:
    """Registers, contexts and bursts of one build, driven one transaction at a time"""

    def __init__(self, build: str | Build = "large", features=RELEASE_FEATURES):
        self.build = BUILDS[build] if isinstance(build, str) else build
        self.features = frozenset(features)
        self.reset()

    def reset(self):
        self.glb_err = 0
        self.irq_en = 0
        self.drop_count = 0
        self.contexts = [Context(self.build, c) for c in range(self.build.contexts)]

    # Outputs
    def take_outputs(self, ctx: int) -> list[tuple[int, int, int]]:
        context = self.contexts[ctx]
        out, context.outputs = context.outputs, []
        return out

    def irq(self) -> bool:
        return bool(self.glb_err & self.irq_en)

    # AXI4-Lite
    def _decode(self, addr: int):
        if addr < CTX_BASE:
            return None, addr
        ctx = (addr - CTX_BASE) // CTX_SPAN
        if ctx >= self.build.contexts:
            return -1, 0
        return ctx, (addr - CTX_BASE) % CTX_SPAN

    def _pending(self, offset: int) -> bool:
        """A pending register of this build; SUBSET words past the build's table are unused"""
        if SUBSET + self.build.table // 2 <= offset < SUBSET + 0x80:
            return False
        return offset in PENDING_MASKS

    def write(self, addr: int, data: int, wstrb: int = 0xF) -> int:
        addr &= 0xFFFFC
        ctx, offset = self._decode(addr)
        if ctx == -1:
            return SLVERR
        byte_mask = sum(0xFF << (8 * i) for i in range(4) if (wstrb >> i) & 1)
        if ctx is None:
            if offset == REG_GLB_ERR:
                self.glb_err &= ~(data & byte_mask)
            elif offset == REG_GLB_IRQ_EN:
                self.irq_en = (self.irq_en & ~byte_mask | data & byte_mask) & 0x3F
            return OKAY
        context = self.contexts[ctx]
        if self._pending(offset):
            if context.frozen is not None:
                context.err |= ERR_FROZEN_WRITE
                self.glb_err |= GLB_FROZEN_WRITE
                return SLVERR
            old = context.pending.get(offset, 0)
            context.pending[offset] = (old & ~byte_mask | data & byte_mask) & PENDING_MASKS[offset]
            return OKAY
        if offset == ERR:
            context.err &= ~(data & byte_mask)
        elif offset == CTRL:
            if byte_mask & 0xFF:
                self._ctrl(ctx, data & 0xFF)
        return OKAY

    def read(self, addr: int) -> tuple[int, int]:
        addr &= 0xFFFFC
        ctx, offset = self._decode(addr)
        if ctx == -1:
            return 0, SLVERR
        if ctx is None:
            build1 = self.build.build1 | int(FEATURE_TWO_ANTENNAS in self.features) << 26
            value = {REG_ID: ID_VALUE, REG_BUILD0: self.build.build0, REG_BUILD1: build1,
                     REG_GLB_ERR: self.glb_err, REG_GLB_IRQ_EN: self.irq_en,
                     REG_DROP_COUNT: self.drop_count}.get(offset, 0)
            return value, OKAY
        context = self.contexts[ctx]
        if self._pending(offset):
            return context.pending.get(offset, 0), OKAY
        saved = context.saved
        if offset == CTRL:
            value = int(context.enabled)
        elif offset == STATUS:
            value = int(context.frozen is not None) | int(context.active is not None) << 1 \
                | int(context.runner is not None) << 2 | (context.reasons & REASON_MASK)
        elif offset == ERR:
            value = context.err
        elif offset == BURSTS:
            value = context.bursts
        elif offset == SYMBOLS:
            value = context.symbols
        elif offset == DROPPED:
            value = context.dropped
        elif offset == SATURATION:
            value = context.saturation
        elif offset == LAST_METRIC:
            value = context.last_metric
        elif offset == LAST_FLAGS:
            value = context.last_flags
        elif offset == SAVED_PHASE:
            value = saved[1] if saved else 0
        elif offset == SAVED_FREQ:
            value = saved[2] & 0xFFFFFF if saved else 0
        elif offset == SAVED_FF:
            value = int(bool(saved) and saved[4] is not None)
        elif offset in (SAVED_EPOCH, SAVED_DRIFT):
            value = 0
            if saved and saved[5] is not None:
                value = saved[5][offset == SAVED_DRIFT] & 0xFFFFFF
        elif offset == SAVED_TIMING:
            value = int(bool(saved) and saved[5] is not None)
        elif offset == SAVED_ANTENNAS:
            value = context.saved_antennas
        elif SAVED_FF_TAPS <= offset < SAVED_FF_TAPS + 4 * self.build.ff_taps:
            i = (offset - SAVED_FF_TAPS) // 4
            value = 0
            if saved and saved[4] is not None:
                re, im = saved[4][i]
                value = (re & 0xFFFF) | (im & 0xFFFF) << 16
        elif SAVED_TAPS <= offset < SAVED_TAPS + 32:
            i = (offset - SAVED_TAPS) // 4
            value = 0
            if saved and i < self.build.taps:
                re, im = saved[0][i]
                value = (re & 0xFFFF) | (im & 0xFFFF) << 16
        else:
            value = 0
        return value, OKAY

    # Configuration life cycle
    def _ranges_of_others(self, ctx: int) -> dict[str, set[int]]:
        rows: dict[str, set[int]] = {}
        for other in self.contexts:
            if other.index == ctx:
                continue
            owned = []
            if other.enabled and other.active is not None:
                owned.append(other.active)
            if other.frozen is not None:
                owned.append(other.frozen)
            for cfg in owned:
                for pool, taken in pool_ranges(cfg, self.build).items():
                    rows.setdefault(pool, set()).update(taken)
        return rows

    def _pool_overlap(self, ctx: int, cfg: ContextConfig) -> bool:
        others = self._ranges_of_others(ctx)
        return any(set(taken) & others.get(pool, set())
                   for pool, taken in pool_ranges(cfg, self.build).items())

    def _refuse(self, context: Context, reasons: int):
        context.reasons = reasons
        context.err |= ERR_REFUSED
        self.glb_err |= GLB_REFUSED

    def _ctrl(self, ctx: int, value: int):
        context = self.contexts[ctx]
        enabled, accepted = context.enabled, context.accepts
        if value & CTRL_COMMIT:
            cfg = ContextConfig.from_words(context.pending)
            reasons = build_check(cfg, self.build, self.features)
            if not reasons & REASON_TRELLIS and self._pool_overlap(ctx, cfg):
                reasons |= REASON_POOL
            if reasons:
                self._refuse(context, reasons)
            else:
                context.frozen = cfg
        enable = bool(value & CTRL_ENABLE)
        if enable and not context.enabled:
            cfg = context.frozen or context.active
            if cfg is not None and self._pool_overlap(ctx, cfg):
                self._refuse(context, REASON_POOL)
            else:
                context.enabled = True
        elif not enable and context.enabled:
            context.enabled = False

        # Reset of an enabled context that stays enabled, disable, enable. The saved state
        # and its antenna count stay.
        if value & CTRL_RESET and enable and enabled:
            if accepted:
                self._abort(ctx)
        if accepted and not context.accepts:
            self._abort(ctx)
            self._drop_open_burst(ctx)
        elif context.accepts and not accepted:
            if context.input_mid_burst:
                context.dropping = True
            self._start(ctx)

    def _drop(self, context: Context, samples: int):
        if samples:
            context.dropped = sat32(context.dropped + samples)
            context.err |= ERR_DROPPED

    def _abort(self, ctx: int):
        """Abort the current burst and drop what is left of it"""
        context = self.contexts[ctx]
        runner = context.runner
        if runner is None:
            return
        self._drop(context, runner.queued)
        if not runner.tlast:
            context.dropping = True
        # Blocks already due still send their data beats, even while they wait for a walker
        runner.finish(aborted=True)
        self._collect(ctx)

    def _drop_open_burst(self, ctx: int):
        """A disable drops a burst in mid-burst at the input that has not started"""
        context = self.contexts[ctx]
        if context.input_mid_burst and context.queue and not context.queue[-1][1]:
            samples, _ = context.queue.pop()
            self._drop(context, len(samples))
            context.dropping = True

    # Stream input
    def beat(self, ctx: int, tdata: int, tlast: bool):
        tlast = bool(tlast)
        if ctx >= self.build.contexts:
            self.drop_count = sat32(self.drop_count + 1)
            self.glb_err |= GLB_DROPPED
            return
        context = self.contexts[ctx]
        context.input_mid_burst = not tlast
        if not context.accepts:
            self.drop_count = sat32(self.drop_count + 1)
            self.glb_err |= GLB_DROPPED
            self._drop(context, 1)
            if tlast:
                context.dropping = False
            return
        if context.dropping:
            self._drop(context, 1)
            context.dropping = not tlast
            return
        sample = (signed(tdata, 12), signed(tdata >> 12, 12), signed(tdata >> 24, 12),
                  signed(tdata >> 36, 12))
        runner = context.runner
        if runner is not None and not runner.tlast:
            runner.add(sample, tlast)
            self._collect(ctx)
        else:
            if not context.queue or context.queue[-1][1]:
                context.queue.append(([], False))
            samples, _ = context.queue[-1]
            samples.append(sample)
            context.queue[-1] = (samples, tlast)
        self._start(ctx)

    def _start(self, ctx: int):
        """Start queued bursts while the context accepts samples, has no current burst and
        every traceback block of the burst before has started"""
        context = self.contexts[ctx]
        while context.runner is None and context.queue and context.accepts:
            if any(beat[1] == 0 for _, beat in context.waiting):
                return
            samples, complete = context.queue[0]
            if len(samples) < 2 and not complete:
                return
            context.queue.pop(0)
            self._init_burst(ctx)
            for i, sample in enumerate(samples):
                context.runner.add(sample, complete and i == len(samples) - 1)
            self._collect(ctx)

    def _init_burst(self, ctx: int):
        context = self.contexts[ctx]
        if context.frozen is not None:
            context.active, context.frozen = context.frozen, None
        cfg = context.active
        p_matrix = ff_start = tim_start = None
        if cfg.from_saved and context.saved is not None:
            taps, theta, omega, p_matrix, ff_start, tim_start = context.saved

            # Channel and filter taps of the other antenna count are not used, nor P with them
            if context.saved_antennas != int(cfg.two_antennas):
                taps, p_matrix, ff_start = cfg.init_taps[: self.build.taps], None, None
        else:
            taps, theta, omega = cfg.init_taps[: self.build.taps], cfg.init_phase, cfg.init_freq
        if cfg.est != EST_RLS:
            p_matrix = None
        if ff_start is None and cfg.ff_init:
            ff_start = cfg.ff_init_taps[: self.build.ff_taps]
        context.runner = BurstRunner(self.build, cfg, list(taps), theta, omega, p_matrix, ff_start,
                                     tim_start)
        context.runner.held = context.held
        context.runner.final_held = context.final_held
        context.runner.serial = context.serial
        context.serial += 1

    def _emit(self, context: Context, serial: int, beat: tuple[int, int, int]):
        if context.trace_held:
            context.waiting.append((serial, beat))
            return
        context.outputs.append(beat)
        if beat[1] == 0:
            context.symbols = sat32(context.symbols + 1)

    def _collect(self, ctx: int):
        context = self.contexts[ctx]
        runner = context.runner
        for beat in runner.beats:
            self._emit(context, runner.serial, beat)
        runner.beats = []
        if runner.done:
            self._close_burst(ctx)

    def _close_burst(self, ctx: int):
        context = self.contexts[ctx]
        status = context.runner.status
        context.bursts = sat32(context.bursts + 1)
        context.last_metric = status["metric"] & (MET_MOD - 1)
        context.last_flags = (status["word0"] >> 24) & 0xFF
        context.saturation = sat32(context.saturation + status["saturation_events"])
        if not (status["short"] or status["aborted"]):
            context.saved = (list(status["taps"]), status["theta"], status["omega"], status["p"],
                             status["ff"], status["timing"])
            context.saved_antennas = int(context.runner.cfg.two_antennas)
        if status["short"] or status["odd"]:
            context.err |= ERR_SHORT if status["short"] else 0
            context.err |= ERR_ODD if status["odd"] else 0
            self.glb_err |= GLB_BURST
        if status["aborted"]:
            context.err |= ERR_ABORTED
            self.glb_err |= GLB_ABORT
        if status["saturation_events"]:
            context.err |= ERR_SATURATION
            self.glb_err |= GLB_SATURATION
        context.runner = None

    def hold_steps(self, ctx: int, held: bool):
        """Keep a context from issuing any step, as output backpressure can, or let it go on.

        The current burst and those that start meanwhile queue their samples."""
        context = self.contexts[ctx]
        context.held = held
        if context.runner is not None:
            context.runner.held = held
            if not held:
                context.runner.advance()
                self._collect(ctx)
        self._start(ctx)

    def hold_final(self, ctx: int, held: bool):
        """Keep a context from issuing its FINAL step, as a status-record room filled by
        records that wait for the held output can, or let it go on.

        Symbol steps still issue, and the blocks that fall due are sent. A disable or reset
        meanwhile aborts the burst after its last symbol step."""
        context = self.contexts[ctx]
        context.final_held = held
        if context.runner is not None:
            context.runner.final_held = held
            if not held:
                context.runner.advance()
                self._collect(ctx)
        self._start(ctx)

    def hold_traceback(self, ctx: int, held: bool):
        """Start no traceback block of a context, as held output can once every traceback
        buffer is full, or let them start.

        Blocks that are due and the status beats behind them wait in order. The next burst
        does not start while a block of the burst before it waits."""
        context = self.contexts[ctx]
        context.trace_held = held
        if not held:
            waiting, context.waiting = context.waiting, []
            for serial, beat in waiting:
                self._emit(context, serial, beat)
            self._start(ctx)

    # Convenience for scripts and tests
    def configure(self, ctx: int, cfg: ContextConfig, enable=True) -> list[tuple[int, int, int]]:
        """Load, commit and enable; returns the (address, data, bresp) writes it made"""
        base = CTX_BASE + ctx * CTX_SPAN
        # A configuration without timing leaves the timing words alone, so clear any left over
        pending = self.contexts[ctx].pending
        stale = any(pending.get(offset, 0) for offset in (TIMING, TIMING_GAIN, INIT_EPOCH, INIT_DRIFT))
        writes = [(base + offset, value) for offset, value in cfg.words(True if stale else None)]
        keep = CTRL_ENABLE if self.contexts[ctx].enabled else 0
        writes.append((base + CTRL, CTRL_COMMIT | keep))
        if enable:
            writes.append((base + CTRL, CTRL_ENABLE))
        return [(addr, value, self.write(addr, value)) for addr, value in writes]


def sample_word(re: int, im: int, re1: int = 0, im1: int = 0) -> int:
    """s_axis_tdata of one instant, antenna 1 in bits 47:24"""
    return (int(re) & 0xFFF) | (int(im) & 0xFFF) << 12 | (int(re1) & 0xFFF) << 24 \
        | (int(im1) & 0xFFF) << 36


def run_burst(build: str | Build, cfg: ContextConfig, samples, init=None):
    """Decode one burst on a fresh context: (data labels, status dict, beats)"""
    build = BUILDS[build] if isinstance(build, str) else build
    if init is None:
        init = (cfg.init_taps[: build.taps], cfg.init_phase, cfg.init_freq)
    runner = BurstRunner(build, cfg, list(init[0]), init[1], init[2],
                         *(init[i] if len(init) > i else None for i in (3, 4, 5)))
    samples = list(samples)
    for i, sample in enumerate(samples):
        runner.add(tuple(int(v) for v in sample), i == len(samples) - 1)
    labels = [beat[0] & 0xF for beat in runner.beats if beat[1] == 0]
    return labels, runner.status, runner.beats, runner.engine
