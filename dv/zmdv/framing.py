"""Superframe, LFSR and Gray maps."""

import numpy as np

SF_LEN = 16384
TRN_LEN = 64
BLK_LEN = 64
BLOCKS = 255
LFSR_W = 23
LFSR_TAP = 18
SEED_X = 0x5D2C47
SEED_Y = 0x1B6E93

QPSK = 0
QAM16 = 1

LLR_W = 6
LLR_MAX = 31

QPSK_SCALE = 1.0 / np.sqrt(2.0)
QAM16_SCALE = 1.0 / np.sqrt(10.0)


def lfsr_bits(seed, count):
    """Output bits b0, b1, ... of the framing LFSR started from seed."""
    mask = (1 << LFSR_W) - 1
    state = seed & mask
    bits = np.empty(count, dtype=np.uint8)
    for i in range(count):
        top = (state >> (LFSR_W - 1)) & 1
        bits[i] = top
        feedback = top ^ ((state >> (LFSR_TAP - 1)) & 1)
        state = ((state << 1) & mask) | feedback
    return bits


def symbol_kind():
    """Per superframe symbol: 0 training, 1 pilot, 2 data."""
    kind = np.full(SF_LEN, 2, dtype=np.uint8)
    kind[:TRN_LEN] = 0
    kind[TRN_LEN::BLK_LEN] = 1
    return kind


KIND = symbol_kind()
DATA_POS = np.flatnonzero(KIND == 2)
PILOT_POS = np.flatnonzero(KIND == 1)
TRN_POS = np.arange(TRN_LEN)
REF_POS = np.flatnonzero(KIND != 2)


def corner(signs_i, signs_q, fmt):
    """Outer-corner symbols from sign bits (1 is negative)."""
    level = 3.0 * QAM16_SCALE if fmt == QAM16 else QPSK_SCALE
    return level * ((1 - 2.0 * signs_i) + 1j * (1 - 2.0 * signs_q))


def reference_bits(seed):
    """Sign bits of the 64 training and 255 pilot symbols, in superframe order."""
    bits = lfsr_bits(seed, 2 * (TRN_LEN + BLOCKS))
    return bits[0::2], bits[1::2]


def reference_symbols(seed, fmt):
    """Training and pilot symbols at REF_POS."""
    signs_i, signs_q = reference_bits(seed)
    return corner(signs_i, signs_q, fmt)


def bits_per_symbol(fmt):
    return 4 if fmt == QAM16 else 2


def _pam4(sign, inner):
    return (1 - 2.0 * sign) * (3.0 - 2.0 * inner)


def map_bits(bits, fmt):
    """Gray map rows of bits (N x 2 or N x 4) to unit-power symbols."""
    bits = np.asarray(bits, dtype=np.int64)
    if fmt == QAM16:
        re = _pam4(bits[:, 0], bits[:, 1])
        im = _pam4(bits[:, 2], bits[:, 3])
        return QAM16_SCALE * (re + 1j * im)
    return QPSK_SCALE * ((1 - 2.0 * bits[:, 0]) + 1j * (1 - 2.0 * bits[:, 1]))


def slice_bits(symbols, fmt):
    """Hard decisions of unit-power symbols, as bit rows."""
    symbols = np.asarray(symbols)
    re, im = symbols.real, symbols.imag
    if fmt == QAM16:
        t = 2.0 * QAM16_SCALE
        return np.stack(
            [re < 0, np.abs(re) < t, im < 0, np.abs(im) < t], axis=1
        ).astype(np.uint8)
    return np.stack([re < 0, im < 0], axis=1).astype(np.uint8)


def constellation(fmt):
    if fmt == QAM16:
        levels = np.array([-3, -1, 1, 3]) * QAM16_SCALE
        return (levels[:, None] + 1j * levels[None, :]).ravel()
    return QPSK_SCALE * np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j])


def maxlog_llr(symbols, fmt, sigma2):
    """Max-log LLRs (positive for bit 0) per dimension, float, columns b0.. in order."""
    symbols = np.asarray(symbols)
    re, im = symbols.real, symbols.imag
    if fmt == QAM16:
        a = QAM16_SCALE
        cols = []
        for y in (re, im):
            # sign bit: nearest level with sign 0 against sign 1
            d0 = np.minimum((y - a) ** 2, (y - 3 * a) ** 2)
            d1 = np.minimum((y + a) ** 2, (y + 3 * a) ** 2)
            cols.append((d1 - d0) / sigma2)
            # magnitude bit: outer levels carry 0, inner levels 1
            o0 = np.minimum((y - 3 * a) ** 2, (y + 3 * a) ** 2)
            o1 = np.minimum((y - a) ** 2, (y + a) ** 2)
            cols.append((o1 - o0) / sigma2)
        return np.stack(cols, axis=1)
    a = QPSK_SCALE
    return np.stack([4 * a * re / sigma2, 4 * a * im / sigma2], axis=1)


class Superframe:
    """Symbols and data bits of one superframe of both polarizations."""

    def __init__(self, index, fmt, rng, seed_x=SEED_X, seed_y=SEED_Y):
        self.index = index
        self.fmt = fmt
        nbits = bits_per_symbol(fmt)
        self.symbols = np.empty((2, SF_LEN), dtype=complex)
        self.bits = np.zeros((2, SF_LEN, 4), dtype=np.uint8)
        for pol, seed in enumerate((seed_x, seed_y)):
            signs_i, signs_q = reference_bits(seed)
            self.symbols[pol, REF_POS] = corner(signs_i, signs_q, fmt)
            ref_bits = np.zeros((REF_POS.size, 4), dtype=np.uint8)
            ref_bits[:, 0] = signs_i
            if fmt == QAM16:
                ref_bits[:, 2] = signs_q
            else:
                ref_bits[:, 1] = signs_q
            self.bits[pol, REF_POS] = ref_bits
            data = rng.integers(0, 2, size=(DATA_POS.size, nbits), dtype=np.uint8)
            self.symbols[pol, DATA_POS] = map_bits(data, fmt)
            self.bits[pol, DATA_POS, :nbits] = data


class Transmitter:
    """Endless stream of superframes; the format of each can be scheduled."""

    def __init__(self, rng, fmt=QPSK, seed_x=SEED_X, seed_y=SEED_Y):
        self.rng = rng
        self.fmt = fmt
        self.seed_x = seed_x
        self.seed_y = seed_y
        self.schedule = {}
        self.frames = []

    def set_format_from(self, index, fmt):
        """Send format fmt from superframe index onward."""
        self.schedule[index] = fmt

    def next_frame(self):
        index = len(self.frames)
        if index in self.schedule:
            self.fmt = self.schedule[index]
        frame = Superframe(index, self.fmt, self.rng, self.seed_x, self.seed_y)
        self.frames.append(frame)
        return frame
