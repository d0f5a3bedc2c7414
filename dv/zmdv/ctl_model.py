"""Reference model of the zm_ctl register map, commit rules and sequencer.

Written from the interface specification (doc/interface.rst), not from
the RTL: register addresses, access types, reset values, legal ranges and
the expected outcome of every request that the tests make.
"""

# symbol-domain tag fields
TAG_TOK = 0
TAG_SLIP = 1
TAG_MARK = 2
TAG_SOF = 5
TAG_MOVED = 6
TAG_SF = 8
TAG_BEAT = 24

SF_LEN = 16384

# synthesizer word width, shown sign extended in TR_FREQ
SYNTH_W = 17

# sequencer states
IDLE, WAIT, CMA, FRAME, FOE, CPR, RDE, DD, LOCKED = range(9)
STATE_NAMES = {
    IDLE: "IDLE", WAIT: "WAIT", CMA: "CMA", FRAME: "FRAME", FOE: "FOE", CPR: "CPR",
    RDE: "RDE", DD: "DD", LOCKED: "LOCKED",
}
TIMED_STATES = (WAIT, CMA, FRAME, FOE, CPR, RDE, DD)
SETTLE = 16
TIMEOUT_UNIT = 256

# restart causes
CAUSE_NONE, CAUSE_LOS, CAUSE_WATCHDOG, CAUSE_SLIP, CAUSE_FRAME, CAUSE_EVM, \
    CAUSE_SINGULAR, CAUSE_TIMEOUT, CAUSE_HOST = range(9)

# interrupt bits
IRQ_LOCKED, IRQ_LOS, IRQ_LOL, IRQ_SLIP, IRQ_SINGULAR, IRQ_FRAME_LOSS, IRQ_TIMEOUT, \
    IRQ_COMMIT_DONE, IRQ_COMMIT_DEFER, IRQ_COMMIT_REFUSE, IRQ_CAPTURE = range(11)
IRQ_MASK = (1 << 11) - 1

# recovery table, first row first: (event, states it applies in, restart state, cause)
_RUNNING = (WAIT, CMA, FRAME, FOE, CPR, RDE, DD, LOCKED)
_ACQUIRING = (CMA, FRAME, FOE, CPR, RDE, DD, LOCKED)
RECOVERY = (
    ("host", _RUNNING, WAIT, CAUSE_HOST),
    ("los", _ACQUIRING, WAIT, CAUSE_LOS),
    ("watchdog", _ACQUIRING, WAIT, CAUSE_WATCHDOG),
    ("singular", _ACQUIRING, CMA, CAUSE_SINGULAR),
    ("slip_tag", (LOCKED,), FRAME, CAUSE_SLIP),
    ("found_low", (FOE, CPR, RDE, DD, LOCKED), FRAME, CAUSE_FRAME),
    ("lol_miss", (LOCKED,), FRAME, CAUSE_FRAME),
    ("lol_slip", (LOCKED,), FRAME, CAUSE_SLIP),
    ("lol_evm", (LOCKED,), FRAME, CAUSE_EVM),
    ("lol_miss", (DD,), FRAME, CAUSE_FRAME),
    ("lol_slip", (DD,), FRAME, CAUSE_SLIP),
    ("timeout", TIMED_STATES, WAIT, CAUSE_TIMEOUT),
)


def restart(state, events):
    """(restart state, cause) of the events that meet in one clock in state, or None.

    A loss of lock is named by its MON_STATUS bit: lol_miss, lol_slip, or
    lol_evm when neither of the others is set. The frame loss row applies
    only from the settle time of the state, as the exits do.
    """
    for event, states, target, cause in RECOVERY:
        if event in events and state in states:
            return target, cause
    return None


CAUSE_IRQ = {
    CAUSE_LOS: IRQ_LOS,
    CAUSE_WATCHDOG: IRQ_LOS,
    CAUSE_EVM: IRQ_LOL,
    CAUSE_SLIP: IRQ_SLIP,
    CAUSE_SINGULAR: IRQ_SINGULAR,
    CAUSE_FRAME: IRQ_FRAME_LOSS,
    CAUSE_TIMEOUT: IRQ_TIMEOUT,
}

# COMMIT_STATUS bits
CS_ARMED, CS_INFLIGHT, CS_DONE, CS_DEFERRED, CS_REFUSED, CS_UNLOCKED, CS_OFFBOUND, \
    CS_CANCELLED = range(8)
CS_SF = 16

# MON_STATUS bits read by ctl
MON_ST_LOL_MISS = 5
MON_ST_LOL_EVM = 6
MON_ST_LOL_SLIP = 7
MON_ST_EVM_VALID = 14
MON_ST_CAPTURE = 24

# windows
WINDOWS = {
    "cd": (0x1000, 0x1000),
    "ad": (0x2000, 0x1000),
    "mo": (0x4000, 0x4000),
}

ID_VALUE = 0x5A4D0100


def beats_per_superframe(p):
    return SF_LEN // p


def _mu_ok(value, params):
    return value >> 16 == 0 and all((value >> s) & 0xF for s in (0, 4, 8, 12))


def _gain_ok(value, params):
    return value & ~0x1F1F == 0 and value & 0x1F != 0 and (value >> 8) & 0x1F != 0


def _taps_ok(value, params):
    return value >> 5 == 0 and value % 2 == 1 and 7 <= value <= params["NTAPS"]


def _nphase_ok(value, params):
    return value in (16, 32, 64) and value <= params["NPHASES"]


def _skew_ok(value, params):
    return value & ~0x1F1F1F1F == 0 and all((value >> s) & 0x1F <= 16 for s in (0, 8, 16, 24))


def _seed_ok(value, params):
    return value >> 23 == 0 and value != 0


def _bit_ok(value, params):
    return value in (0, 1)


class Reg:
    """One register: address, access type, reset value, held bits and range rule."""

    def __init__(self, name, addr, access, reset=0, held=0xFFFFFFFF, check=None):
        self.name = name
        self.addr = addr
        self.access = access
        self.reset = reset
        self.held = held
        self.check = check

    def reset_value(self, params):
        return self.reset(params) if callable(self.reset) else self.reset

    def legal(self, value, params):
        return self.check is None or self.check(value, params)


def _build(params):
    return params["P"] | params["NTAPS"] << 8 | params["NPHASES"] << 16


# zm_mon read-only words on mo_regs, in word order
MON_RO_WORDS = (
    ("SNR_X", 0x0218), ("SNR_Y", 0x021C), ("EVM", 0x0220), ("MSE_X", 0x0224),
    ("MSE_Y", 0x0228), ("MEAS_STATUS", 0x022C), ("BER_X", 0x0230), ("BER_Y", 0x0234),
    ("BER_BITS", 0x0238), ("FREQ_COARSE", 0x023C), ("FREQ_FINE", 0x0260),
    ("CAP_STATUS", 0x026C), ("CAP_FRAME", 0x0270),
)

# access: RW, RO (live status), RC (committed, read only), W1C, WO, CMD (commit request).
# A reset of None is given by the unit specification; the tests read it from zm_regs.vh.
REGS = [
    Reg("ID", 0x0000, "RO", ID_VALUE),
    Reg("BUILD", 0x0004, "RO", _build),
    Reg("CTRL", 0x0008, "RW", 0x1, held=0x3),
    Reg("STATUS", 0x000C, "RO"),
    Reg("CAUSE", 0x0010, "RO", 0),
    Reg("IRQ_STATUS", 0x0014, "W1C", 0, held=IRQ_MASK),
    Reg("IRQ_ENABLE", 0x0018, "RW", 0, held=IRQ_MASK),
    Reg("FRAME", 0x001C, "RO"),
    Reg("COMMIT", 0x0040, "CMD", 0, held=0xFFFF),
    Reg("COMMIT_CANCEL", 0x0044, "WO", 0),
    Reg("COMMIT_STATUS", 0x0048, "RO", 0),
    Reg("COMMIT_LEAD", 0x004C, "RO"),
    Reg("SH_FORMAT", 0x0060, "RW", 0, held=0x1, check=_bit_ok),
    Reg("SH_CD_BANK", 0x0064, "RW", 0, held=0x1, check=_bit_ok),
    Reg("SH_TAPS", 0x0068, "RW", lambda p: p["NTAPS"], held=0x1F, check=_taps_ok),
    Reg("SH_MU", 0x006C, "RW", 0x6686, held=0xFFFF, check=_mu_ok),
    Reg("SH_TR_GAIN", 0x0070, "RW", 0x0E08, held=0x1F1F, check=_gain_ok),
    Reg("SH_FOE_GAIN", 0x0074, "RW", 0x0C06, held=0x1F1F, check=_gain_ok),
    Reg("SH_NPHASE", 0x0078, "RW", lambda p: p["NPHASES"], held=0x7F, check=_nphase_ok),
    Reg("ACT_FORMAT", 0x0080, "RC", 0),
    Reg("ACT_CD_BANK", 0x0084, "RC", 0),
    Reg("ACT_TAPS", 0x0088, "RC", lambda p: p["NTAPS"]),
    Reg("ACT_MU", 0x008C, "RC", 0x6686),
    Reg("ACT_TR_GAIN", 0x0090, "RC", 0x0E08),
    Reg("ACT_FOE_GAIN", 0x0094, "RC", 0x0C06),
    Reg("ACT_NPHASE", 0x0098, "RC", lambda p: p["NPHASES"]),
    Reg("ING_SKEW", 0x0100, "RW", 0, check=_skew_ok),
    Reg("ING_DC", 0x0104, "RW", None),
    Reg("ING_GSOP", 0x0108, "RW", None),
    Reg("ING_AGC", 0x010C, "RW", None),
    Reg("ING_POWER_X", 0x0110, "RO"),
    Reg("ING_POWER_Y", 0x0114, "RO"),
    Reg("ING_CLIP", 0x0118, "RO"),
    Reg("TR_CTRL", 0x0140, "RW", None),
    Reg("TR_STATUS", 0x0144, "RO"),
    Reg("TR_SLIPS", 0x0148, "RO"),
    Reg("TR_FREQ", 0x014C, "RO"),
    Reg("TR_PATH", 0x0150, "RW", None),
    Reg("ADAPT_CTRL", 0x0160, "RW", None),
    Reg("ADAPT_STATUS", 0x0164, "RO"),
    Reg("ADAPT_THR", 0x0168, "RW", 0x019A0400),
    Reg("ADAPT_ERR", 0x016C, "RO"),
    Reg("ADAPT_CENTROID", 0x0170, "RO"),
    Reg("SYNC_CTRL", 0x0180, "RW", None),
    Reg("SYNC_SEED_X", 0x0184, "RW", 0x005D2C47, check=_seed_ok),
    Reg("SYNC_SEED_Y", 0x0188, "RW", 0x001B6E93, check=_seed_ok),
    Reg("SYNC_STATUS", 0x018C, "RO"),
    Reg("SYNC_MISSES", 0x0190, "RO"),
    Reg("FOE_CTRL", 0x01A0, "RW", None),
    Reg("FOE_FREQ", 0x01A4, "RO"),
    Reg("CPR_CTRL", 0x01C0, "RW", None),
    Reg("CPR_STATUS", 0x01C4, "RO"),
    Reg("DEMAP_CTRL", 0x01E0, "RW", None),
    Reg("DEMAP_SIGMA_X", 0x01E4, "RO"),
    Reg("DEMAP_SIGMA_Y", 0x01E8, "RO"),
    Reg("MON_LOS", 0x0200, "RW", None),
    Reg("MON_WATCHDOG", 0x0204, "RW", None),
    Reg("MON_LOL", 0x0208, "RW", None),
    Reg("MON_STATUS", 0x020C, "RO"),
    Reg("MON_FREQ", 0x0210, "RO"),
    Reg("MON_MEAS", 0x0214, "RW", None),
] + [
    Reg(f"MON_{name}", addr, "RO") for name, addr in MON_RO_WORDS
] + [
    Reg("MON_CAP_CTRL", 0x0264, "RW", None),
    Reg("MON_CAP_CMD", 0x0268, "WO", 0),
] + [
    Reg(f"SEQ_TO_{STATE_NAMES[state]}", 0x0240 + 4 * index, "RW", 0x2000, held=0xFFFF)
    for index, state in enumerate(TIMED_STATES)
]

BY_NAME = {reg.name: reg for reg in REGS}
BY_ADDR = {reg.addr: reg for reg in REGS}

# unit configuration registers, whose reset values the unit sections define
UNIT_DEFINED_RESET = (
    "ING_SKEW", "ING_DC", "ING_GSOP", "ING_AGC", "TR_CTRL", "TR_PATH", "ADAPT_CTRL", "SYNC_CTRL",
    "FOE_CTRL", "CPR_CTRL", "DEMAP_CTRL", "MON_LOS", "MON_WATCHDOG", "MON_LOL", "MON_MEAS",
    "MON_CAP_CTRL",
)

# live status registers and the inputs they show
STATUS_SOURCES = {
    "ING_POWER_X": lambda s: s["ig_power_x"],
    "ING_POWER_Y": lambda s: s["ig_power_y"],
    "ING_CLIP": lambda s: s["ig_clip_y"] << 16 | s["ig_clip_x"],
    "TR_STATUS": lambda s: s["tr_status"],
    "TR_SLIPS": lambda s: s["tr_slip_count"],
    "TR_FREQ": lambda s: s["synth_freq"] | ((0xFFFFFFFF << SYNTH_W) & 0xFFFFFFFF if s["synth_freq"] >> (SYNTH_W - 1) else 0),
    "ADAPT_STATUS": lambda s: s["ad_status"],
    "ADAPT_ERR": lambda s: s["ad_err"],
    "ADAPT_CENTROID": lambda s: s["ad_centroid"],
    "SYNC_STATUS": lambda s: s["sy_status"],
    "SYNC_MISSES": lambda s: s["sy_misses"],
    "FOE_FREQ": lambda s: s["fo_freq"],
    "CPR_STATUS": lambda s: s["cp_status"],
    "DEMAP_SIGMA_X": lambda s: s["dm_sigma_x"],
    "DEMAP_SIGMA_Y": lambda s: s["dm_sigma_y"],
    "MON_STATUS": lambda s: s["mo_status"],
    "MON_FREQ": lambda s: s["fo_freq"],
}
STATUS_SOURCES.update({
    f"MON_{name}": (lambda s, word=word: s["mo_regs"] >> (32 * word) & 0xFFFFFFFF)
    for word, (name, _) in enumerate(MON_RO_WORDS)
})

COMMITTED = ("FORMAT", "CD_BANK", "TAPS", "MU", "TR_GAIN", "FOE_GAIN", "NPHASE")


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def merge(old, data, strb):
    """Value a register would take from a write with byte strobes."""
    mask = strobe_mask(strb)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def is_unmapped(addr):
    addr &= ~3
    if addr in BY_ADDR:
        return False
    return not any(base <= addr < base + size for base, size in WINDOWS.values())


def window_of(addr):
    for unit, (base, size) in WINDOWS.items():
        if base <= addr < base + size:
            return unit, (addr - base) >> 2
    return None, None


def legal_values(name, params):
    """A few legal values of a range-checked register."""
    if name in ("SH_FORMAT", "SH_CD_BANK"):
        return [0, 1]
    if name == "SH_TAPS":
        return list(range(7, params["NTAPS"] + 1, 2))
    if name == "SH_NPHASE":
        return [n for n in (16, 32, 64) if n <= params["NPHASES"]]
    if name == "SH_MU":
        return [0x1111, 0xFFFF, 0x8A86, 0x2345]
    if name in ("SH_TR_GAIN", "SH_FOE_GAIN"):
        return [0x0101, 0x1F1F, 0x0E08, 0x1003]
    if name == "ING_SKEW":
        return [0, 0x10101010, 0x0F00_0A03, 0x00100000]
    if name in ("SYNC_SEED_X", "SYNC_SEED_Y"):
        return [1, 0x7FFFFF, 0x123456]
    raise KeyError(name)


def illegal_values(name, params):
    """Values that every build must refuse."""
    if name in ("SH_FORMAT", "SH_CD_BANK"):
        return [2, 0x80000000, 0x101]
    if name == "SH_TAPS":
        return [0, 5, 8, params["NTAPS"] + 1, params["NTAPS"] + 2, 27, 31, 0x27]
    if name == "SH_NPHASE":
        return [0, 8, 24, 48, 128, params["NPHASES"] * 2] + \
            ([64] if params["NPHASES"] < 64 else []) + ([32] if params["NPHASES"] < 32 else [])
    if name == "SH_MU":
        return [0, 0x8A80, 0x0A86, 0x18A86, 0x8086]
    if name in ("SH_TR_GAIN", "SH_FOE_GAIN"):
        return [0, 0x0E00, 0x0008, 0x0E28, 0x4E08, 0x10E08]
    if name == "ING_SKEW":
        return [17, 0x11 << 8, 0x1F << 24, 0x20, 0x0000_0080]
    if name in ("SYNC_SEED_X", "SYNC_SEED_Y"):
        return [0, 0x800000, 0xFF000001]
    raise KeyError(name)


def expected_target(written_sf, arm_pos, beats_sf):
    """Superframe a commit applies at, from the position of the first
    ADC beat that can carry its token (the beat presented in the clock in
    which the commit write completes, or the next one).

    Returns (target superframe, deferred).
    """
    target_pos = written_sf * beats_sf
    # compare modulo the 16-bit superframe counter
    period = 65536 * beats_sf
    ahead = (target_pos - arm_pos) % period
    if ahead < period // 2:
        return written_sf, False
    return (arm_pos // beats_sf + 1) & 0xFFFF, True
