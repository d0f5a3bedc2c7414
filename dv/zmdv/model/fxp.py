"""Fixed-point helpers shared by the transaction models.

Every helper works on NumPy int64 arrays (or Python ints) and states its
rounding and saturation explicitly, so a model reads like the arithmetic
in the unit specifications.
"""

import math

import numpy as np

# widths and units of the shared include
ADC_W = 8
SW = 12
CD_W = 12
TAP_W = 16
LLR_W = 6
SYNTH_W = 17
SYM_ONE = 1024
CD_ONE = 1024
TAP_ONE = 16384
LLR_MAX = 31
PHASE_W = 10
SC_W = 12
SC_ONE = 2047
CMUL_LAT = 3
SINCOS_LAT = 2

# frame constants
SF_LEN = 16384
TRN_LEN = 64
BLK_LEN = 64
BLOCKS = 255
SF_W = 16
BEAT_W = 12
LFSR_W = 23
LFSR_TAP = 18
SEED_X = 0x5D2C47
SEED_Y = 0x1B6E93


def i64(value):
    """Return value as an int64 array."""
    return np.asarray(value, dtype=np.int64)


def sat(value, width):
    """Saturate to the signed range of width bits."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    # minimum and maximum take a fraction of the time of np.clip on small arrays
    return np.minimum(np.maximum(i64(value), low), high)


def usat(value, width):
    """Saturate to the unsigned range of width bits."""
    return np.minimum(np.maximum(i64(value), 0), (1 << width) - 1)


def wrap(value, width):
    """Wrap to a signed value of width bits (two's complement overflow)."""
    value = i64(value) & ((1 << width) - 1)
    return value - ((value >> (width - 1)) << width)


def uwrap(value, width):
    """Wrap to an unsigned value of width bits."""
    return i64(value) & ((1 << width) - 1)


def round_shift(value, shift):
    """Arithmetic right shift by shift bits, rounding half up."""
    value = i64(value)
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def trunc_shift(value, shift):
    """Arithmetic right shift (floor)."""
    value = i64(value)
    if shift <= 0:
        return value << (-shift)
    return value >> shift


def round_sat(value, shift, width):
    """Round half up by shift bits, then saturate to width bits."""
    return sat(round_shift(value, shift), width)


def cmul(ar, ai, br, bi, shift=14, out_w=12):
    """zm_cmul: exact complex product, round half up by shift, saturate."""
    ar, ai, br, bi = i64(ar), i64(ai), i64(br), i64(bi)
    pr = ar * br - ai * bi
    pi = ar * bi + ai * br
    return round_sat(pr, shift, out_w), round_sat(pi, shift, out_w)


def _sincos_table():
    phase = np.arange(1 << PHASE_W)
    angle = 2.0 * math.pi * phase / (1 << PHASE_W)
    cos = np.floor(SC_ONE * np.cos(angle) + 0.5).astype(np.int64)
    sin = np.floor(SC_ONE * np.sin(angle) + 0.5).astype(np.int64)
    return cos, sin


SIN_COS = _sincos_table()


def sincos(phase):
    """zm_sincos: (cos, sin) of a phase in units of 1/1024 turn."""
    index = uwrap(phase, PHASE_W)
    return SIN_COS[0][index], SIN_COS[1][index]


def recip(din, frac=32, out_w=16):
    """zm_recip: min(2^out_w - 1, floor(2^frac / din)), all ones for zero."""
    din = i64(din)
    full = (1 << out_w) - 1
    safe = np.where(din == 0, 1, din)
    quotient = np.where(din == 0, full, (1 << frac) // safe)
    return np.minimum(quotient, full)


def clog2(value):
    """Ceiling of log2, as $clog2."""
    return max(0, (int(value) - 1).bit_length())


def lane_w(p):
    """Width of a lane index (ZM_LANE_W)."""
    return clog2(p) if p > 1 else 1


def unpack(bus, count, width, signed=True):
    """Split a packed bus (Python int, lane 0 in the low bits) into lanes."""
    # shift a narrow bus apart in Python, which is faster than the bit matrix below
    if count <= UNPACK_SHIFT_MAX:
        bus = int(bus)
        mask = (1 << width) - 1
        value = np.array([(bus >> (k * width)) & mask for k in range(count)], dtype=np.int64)
        if signed:
            value = value - ((value >> (width - 1)) << width)
        return value
    nbytes = (count * width + 7) // 8
    raw = np.frombuffer(int(bus).to_bytes(nbytes, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: count * width].reshape(count, width)
    weights = np.left_shift(np.int64(1), np.arange(width, dtype=np.int64))
    value = bits.astype(np.int64) @ weights
    if signed:
        value = value - ((value >> (width - 1)) << width)
    return value


# lane count up to which unpack shifts the bus apart in Python
UNPACK_SHIFT_MAX = 48


def pack(values, width):
    """Pack lanes (lane 0 in the low bits) into one Python int."""
    values = uwrap(np.asarray(values).reshape(-1), width)
    bits = ((values[:, None] >> np.arange(width, dtype=np.int64)) & 1).astype(np.uint8)
    raw = np.packbits(bits.reshape(-1), bitorder="little")
    return int.from_bytes(raw.tobytes(), "little")


def field(word, lsb, width):
    """Unsigned field of an integer word."""
    return (int(word) >> lsb) & ((1 << width) - 1)


def sfield(word, lsb, width):
    """Signed field of an integer word."""
    value = field(word, lsb, width)
    return value - ((value >> (width - 1)) << width)
